// Miter of the original and the m058 mutant of mo_dba_size
module mo_m058_miter
  import mo_pkg::*;
  import mo_dba_pkg::*;
(
  input logic                     clk_i,
  input sla_class_e               sla_class_i,
  input bytes_t                   window_part_i,
  input bytes_t                   minimum_part_i,
  input logic       [TOKEN_W-1:0] cir_bytes_i,
  input logic       [TOKEN_W-1:0] pir_bytes_i,
  input logic       [ QLEN_W-1:0] excess_cap_i,
  input pool_t                    pool_i
);

  typedef struct packed {
    bytes_t total_o;
    bytes_t committed_o;
    logic   sufficient_o;
  } ports_t;

  ports_t original;
  ports_t mutant;

  // Both copies
  mo_dba_size_original u_original (
    .sla_class_i   (sla_class_i),
    .window_part_i (window_part_i),
    .minimum_part_i(minimum_part_i),
    .cir_bytes_i   (cir_bytes_i),
    .pir_bytes_i   (pir_bytes_i),
    .excess_cap_i  (excess_cap_i),
    .pool_i        (pool_i),
    .total_o       (original.total_o),
    .committed_o   (original.committed_o),
    .sufficient_o  (original.sufficient_o)
  );

  mo_dba_size_mutant u_mutant (
    .sla_class_i   (sla_class_i),
    .window_part_i (window_part_i),
    .minimum_part_i(minimum_part_i),
    .cir_bytes_i   (cir_bytes_i),
    .pir_bytes_i   (pir_bytes_i),
    .excess_cap_i  (excess_cap_i),
    .pool_i        (pool_i),
    .total_o       (mutant.total_o),
    .committed_o   (mutant.committed_o),
    .sufficient_o  (mutant.sufficient_o)
  );

  // Equivalence
  ports_a :
  assert property (@(posedge clk_i) original == mutant);

endmodule
