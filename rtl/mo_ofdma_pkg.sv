// OFDMA allocator types for its frame records, members and sizing
package mo_ofdma_pkg;

  import mo_pkg::*;

  // Member list
  localparam int unsigned MEMBERS = 512;
  localparam int unsigned MEMBER_INDEX_W = 9;
  localparam int unsigned BLOCK_COUNT_W = BLOCK_W + 1;

  // Start and egress offsets from the frame's arrival, in TQ
  localparam int unsigned OFFSET_W = 19;

  typedef logic [MEMBER_INDEX_W-1:0] member_index_t;
  typedef logic [BLOCK_COUNT_W-1:0] block_count_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  // One member, as the completion needs it
  typedef struct packed {
    grant_kind_e kind;
    llid_t       llid;
    epoch_t      epoch;
    tag_t        tag;
  } ofdma_member_t;

  // Closed frame: its members are contiguous in the member ring
  typedef struct packed {
    member_index_t first;
    block_count_t  count;
  } ofdma_frame_record_t;

  // Sized grant on its way to the open frame
  typedef struct packed {
    grant_req_t   grant;
    block_count_t blocks;
    logic         trimmed;
    bytes_t       refund_bytes;
    logic         moved;
    tq_t          moved_from;
    offset_t      start_offset;
    offset_t      egress_offset;
  } ofdma_sized_t;

endpackage
