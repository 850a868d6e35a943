// Records passed from the RTT engine's fetch side to its Data Out buffer.
package mo_rtt_pkg;

  import mo_pkg::*;

  localparam int unsigned SegIdWidth = 5;

  typedef logic [SegIdWidth-1:0] seg_id_t;
  typedef logic [DoutSegWidth-1:0] seg_len_t;

  // One Data Out segment, or an empty marker that closes a discarded grant
  typedef struct packed {
    logic     empty;
    logic     grant_last;
    seg_id_t  seg_id;
    tag_t     tag;
    lun_t     lun;
    len_t     offset;
    seg_len_t length;
  } seg_rec_t;

  // One read request, in the order its data returns
  typedef struct packed {
    seg_id_t seg_id;
    tag_t    tag;
    logic    seg_end;
  } req_rec_t;

endpackage
