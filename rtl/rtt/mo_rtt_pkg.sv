// Records passed from the RTT engine's fetch side to its Data Out buffer.
package mo_rtt_pkg;

  import mo_pkg::*;

  localparam int unsigned SegIdWidth = 5;

  typedef logic [SegIdWidth-1:0] seg_id_t;
  typedef logic [DoutSegWidth-1:0] seg_len_t;

  // Largest segment, used for a Query write so that its data is never split
  localparam logic [DoutSegWidth-1:0] QuerySegBytes = DoutSegWidth'(65536);

  // Grant from the receive parser, or the local grant of a Query write
  typedef struct packed {
    grant_t grant;
    logic   query;
  } rtt_grant_t;

  // One Data Out segment, or an empty marker that closes a discarded grant
  typedef struct packed {
    logic     empty;
    logic     grant_last;
    logic     query;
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
