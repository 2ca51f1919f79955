#include "axi_driver.h"

namespace tb {

AxiDriver::Handle AxiDriver::write(uint32_t address, uint32_t data, Cycle now) {
  auto transfer = std::make_shared<Transfer>();
  transfer->write = true;
  transfer->address = address;
  transfer->data = data;
  transfer->issue_cycle = now;
  transfer->address_delay = delay();
  transfer->data_delay = delay();
  transfer->response_delay = delay();
  writes_.push_back(transfer);
  start_next(now);
  return transfer;
}

AxiDriver::Handle AxiDriver::read(uint32_t address, Cycle now) {
  auto transfer = std::make_shared<Transfer>();
  transfer->address = address;
  transfer->issue_cycle = now;
  transfer->address_delay = delay();
  transfer->response_delay = delay();
  reads_.push_back(transfer);
  start_next(now);
  return transfer;
}

void AxiDriver::start_next(Cycle now) {
  (void)now;
  if (!write_active_ && !writes_.empty()) {
    write_active_ = writes_.front();
    writes_.pop_front();
  }
  if (!read_active_ && !reads_.empty()) {
    read_active_ = reads_.front();
    reads_.pop_front();
  }
}

void AxiDriver::drive(Vmo_top* top) {
  top->s_axil_awvalid_i = 0;
  top->s_axil_wvalid_i = 0;
  top->s_axil_bready_i = 0;
  top->s_axil_arvalid_i = 0;
  top->s_axil_rready_i = 0;
  top->s_axil_awprot_i = 0;
  top->s_axil_arprot_i = 0;
  top->s_axil_wstrb_i = 0xF;

  if (write_active_) {
    Transfer& transfer = *write_active_;
    top->s_axil_awaddr_i = transfer.address;
    top->s_axil_wdata_i = transfer.data;
    top->s_axil_awvalid_i = !transfer.address_sent && transfer.address_delay == 0;
    top->s_axil_wvalid_i = !transfer.data_sent && transfer.data_delay == 0;
    top->s_axil_bready_i = transfer.address_sent && transfer.data_sent && transfer.response_delay == 0;
  }
  if (read_active_) {
    Transfer& transfer = *read_active_;
    top->s_axil_araddr_i = transfer.address;
    top->s_axil_arvalid_i = !transfer.address_sent && transfer.address_delay == 0;
    top->s_axil_rready_i = transfer.address_sent && transfer.response_delay == 0;
  }
}

void AxiDriver::sample(Vmo_top* top, Cycle now) {
  // Responses without a request
  if (top->s_axil_bvalid_o && !(write_active_ && write_active_->address_sent && write_active_->data_sent))
    fail(format("AXI write response with no write outstanding at cycle %lld", (long long)now));
  if (top->s_axil_rvalid_o && !(read_active_ && read_active_->address_sent))
    fail(format("AXI read response with no read outstanding at cycle %lld", (long long)now));

  if (write_active_) {
    Transfer& transfer = *write_active_;
    bool both_sent = transfer.address_sent && transfer.data_sent;
    if (top->s_axil_awvalid_i && top->s_axil_awready_o) {
      transfer.address_sent = true;
      transfer.address_cycle = now;
    } else if (!transfer.address_sent && transfer.address_delay > 0) {
      transfer.address_delay--;
    }
    if (top->s_axil_wvalid_i && top->s_axil_wready_o) {
      transfer.data_sent = true;
      transfer.data_cycle = now;
    } else if (!transfer.data_sent && transfer.data_delay > 0) {
      transfer.data_delay--;
    }
    if (both_sent) {
      if (top->s_axil_bvalid_o && top->s_axil_bready_i) {
        transfer.response = top->s_axil_bresp_o;
        transfer.done = true;
        transfer.done_cycle = now;
        write_active_.reset();
      } else if (transfer.response_delay > 0) {
        transfer.response_delay--;
      }
    }
  }

  if (read_active_) {
    Transfer& transfer = *read_active_;
    bool address_was_sent = transfer.address_sent;
    if (top->s_axil_arvalid_i && top->s_axil_arready_o) {
      transfer.address_sent = true;
      transfer.address_cycle = now;
    } else if (!transfer.address_sent && transfer.address_delay > 0) {
      transfer.address_delay--;
    }
    if (address_was_sent) {
      if (top->s_axil_rvalid_o && top->s_axil_rready_i) {
        transfer.read_data = top->s_axil_rdata_o;
        transfer.response = top->s_axil_rresp_o;
        transfer.done = true;
        transfer.done_cycle = now;
        read_active_.reset();
      } else if (transfer.response_delay > 0) {
        transfer.response_delay--;
      }
    }
  }
  start_next(now);
}

void AxiDriver::clear() {
  writes_.clear();
  reads_.clear();
  write_active_.reset();
  read_active_.reset();
}

}  // namespace tb
