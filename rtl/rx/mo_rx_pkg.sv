// Records passed between the stages of the receive parser.
package mo_rx_pkg;

  import mo_pkg::*;

  // Transfer offsets and lengths never exceed 32 MiB, so the table keeps 26 bits.
  localparam int unsigned XferLenWidth = $clog2(MaxTransferBytes) + 1;

  // Beats in one packet, header included
  localparam int unsigned BeatCountWidth = LenWidth - 3 + 1;

  // Answers carry at most this much data segment to the response buffer
  localparam int unsigned AnswerSegWidth = 16;

  // RECEIVE TABLE ROW
  // A tag is either read or written, so one offset serves as the expected Data In
  // offset and as the next grant offset. The bytes still allowed are kept beside
  // it, so the length check is a compare with no add in front.
  typedef struct packed {
    desc_kind_e              kind;
    dir_e                    dir;
    logic [XferLenWidth-1:0] remaining;
    logic [XferLenWidth-1:0] next_offset;
  } rx_row_t;

  // STREAM BEAT
  typedef struct packed {
    logic [LinkDataWidth-1:0] data;
    logic                     last;
    logic                     cut;   // end of a packet that the link layer abandoned, no data
  } rx_beat_t;

  // PACKET ROUTING
  typedef enum logic [1:0] {
    RouteDrop    = 2'd0,  // discard every beat up to last
    RouteData    = 2'd1,  // payload beats to the scatter list
    RouteRespBuf = 2'd2   // every beat to the response buffer
  } rx_route_e;

  typedef struct packed {
    rx_route_e                 route;
    logic                      check_len;    // beat count must match the header
    logic [BeatCountWidth-1:0] total_beats;  // 4 + ceil(seg_len / 8)
    logic [LinkKeepWidth-1:0]  tail_keep;    // keep of the final beat
    din_hdr_t                  din_hdr;
    logic                      answer;       // answer event after a well formed last beat
    answer_t                   answer_rec;
    tag_t                      tag;
    logic [7:0]                type_byte;    // header byte 0, for the error log
    logic                      late;         // dropped as late traffic
    logic                      tm;           // task management event after a well formed last beat
    tm_resp_t                  tm_rec;
    err_code_e                 err_code;     // check failure, logged at the packet end
    logic                      err_on_tag;
  } rx_cmd_t;

endpackage
