// Sizes, word formats, CRCs and unit-to-unit records of the link-layer engine.
package mo_link_pkg;

  // Constants here serve every unit, the proofs and the software header, and
  // no single build uses all of them.
  // verilator lint_off UNUSEDPARAM

  // CONFIGURATION
  typedef struct packed {
    int unsigned BufWords;    // replay buffer and receive buffer, 64-bit words
    int unsigned TableDepth;  // frame table entries, at most 64
    int unsigned RxFrames;    // receive frame FIFO entries, BufWords / MinCharge
  } mo_link_cfg_t;

  localparam mo_link_cfg_t MoLinkDefaultCfg = '{BufWords: 512, TableDepth: 64, RxFrames: 64};

  // Proof size
  localparam mo_link_cfg_t MoLinkSmallCfg = '{BufWords: 64, TableDepth: 8, RxFrames: 8};

  // WIDTHS AND LIMITS
  localparam int unsigned WordWidth = 64;
  localparam int unsigned KeepWidth = WordWidth / 8;
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned PhaseWidth = 8;
  localparam int unsigned CreditWidth = 16;
  localparam int unsigned BytesWidth = 9;  // 1 to 256
  localparam int unsigned FrameWordsWidth = 6;  // 1 to 32
  localparam int unsigned MaxFrameWords = 32;
  localparam int unsigned MinCharge = 8;  // credit words charged per frame at least
  localparam int unsigned TimerWidth = 16;
  localparam int unsigned LimitWidth = 4;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned NumCounters = 16;
  localparam int unsigned NumCauses = 8;
  localparam int unsigned AxilAddrWidth = 12;
  localparam int unsigned AxilDataWidth = 32;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [BytesWidth-1:0] bytes_t;
  typedef logic [FrameWordsWidth-1:0] frame_words_t;
  typedef logic [TimerWidth-1:0] timer_t;

  // WORD FORMAT
  typedef enum logic [7:0] {
    TypeStart = 8'h07,
    TypeEnd   = 8'h38,
    TypeAfc   = 8'hC1,
    TypeNac   = 8'hE6,
    TypeInit  = 8'h9A
  } word_type_e;

  localparam int unsigned TypeLsb = 56;
  localparam int unsigned SeqLsb = 48;
  localparam int unsigned CountLsb = 40;  // start word, byte count less one
  localparam int unsigned FirstBit = 39;  // start word
  localparam int unsigned LastBit = 38;  // start word
  localparam int unsigned LimitLsb = 32;  // AFC credit limit
  localparam int unsigned BufSizeLsb = 40;  // INIT receive buffer words
  localparam int unsigned HeardBit = 39;  // INIT
  localparam int unsigned PhaseLsb = 24;  // INIT own phase
  localparam int unsigned EchoLsb = 16;  // INIT and AFC, peer phase echoed
  localparam int unsigned Crc16Lsb = 0;

  // Start word fields
  typedef struct packed {
    seq_t   seq;
    bytes_t bytes;  // 1 to 256
    logic   first;
    logic   last;
  } start_fields_t;

  // LINK STATE
  typedef enum logic [1:0] {
    LinkDown = 2'd0,
    LinkInit = 2'd1,
    LinkUp   = 2'd2
  } link_state_e;

  typedef enum logic [2:0] {
    DownNone     = 3'd0,
    DownDisabled = 3'd1,
    DownPeer     = 3'd2,
    DownReplay   = 3'd3,
    DownProtocol = 3'd4
  } down_cause_e;

  // REGISTERS
  localparam logic [31:0] LinkIdValue = 32'h4D4F_4C4B;
  localparam logic [31:0] LinkVersionValue = 32'h0001_0000;

  localparam logic [AxilAddrWidth-1:0] RegId = 12'h000;
  localparam logic [AxilAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [AxilAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [AxilAddrWidth-1:0] RegMaxPayload = 12'h00C;
  localparam logic [AxilAddrWidth-1:0] RegAfcFrames = 12'h010;
  localparam logic [AxilAddrWidth-1:0] RegAfcTimer = 12'h014;
  localparam logic [AxilAddrWidth-1:0] RegAfcRefresh = 12'h018;
  localparam logic [AxilAddrWidth-1:0] RegNacTimer = 12'h01C;
  localparam logic [AxilAddrWidth-1:0] RegReplayTimer = 12'h020;
  localparam logic [AxilAddrWidth-1:0] RegInitTimer = 12'h024;
  localparam logic [AxilAddrWidth-1:0] RegReplayLimit = 12'h028;
  localparam logic [AxilAddrWidth-1:0] RegStatus = 12'h030;
  localparam logic [AxilAddrWidth-1:0] RegCredit = 12'h034;
  localparam logic [AxilAddrWidth-1:0] RegSeq = 12'h038;
  localparam logic [AxilAddrWidth-1:0] RegPeer = 12'h03C;
  localparam logic [AxilAddrWidth-1:0] RegIntCause = 12'h040;
  localparam logic [AxilAddrWidth-1:0] RegIntEnable = 12'h044;
  localparam logic [AxilAddrWidth-1:0] RegCounterBase = 12'h080;

  // Counter indices, in register order
  typedef enum int unsigned {
    CntFramesSent     = 0,
    CntFramesReplayed = 1,
    CntReplays        = 2,
    CntFramesReceived = 3,
    CntCrcErrors      = 4,
    CntFrameErrors    = 5,
    CntSeqErrors      = 6,
    CntDuplicates     = 7,
    CntCtrlErrors     = 8,
    CntNacsSent       = 9,
    CntNacsReceived   = 10,
    CntAfcsSent       = 11,
    CntAfcsReceived   = 12,
    CntProtocolErrors = 13,
    CntTxDiscards     = 14,
    CntRxDiscards     = 15
  } counter_e;

  // Interrupt cause bits
  typedef enum int unsigned {
    CauseInit      = 0,
    CauseUp        = 1,
    CauseDown      = 2,
    CauseRxError   = 3,
    CauseCtrlError = 4,
    CauseReplay    = 5,
    CauseProtocol  = 6,
    CauseDiscard   = 7
  } cause_e;

  // Reset values
  localparam bytes_t MaxPayloadReset = 9'd256;
  localparam logic [4:0] AfcFramesReset = 5'd4;
  localparam timer_t AfcTimerReset = 16'd64;
  localparam timer_t AfcRefreshReset = 16'd2048;
  localparam timer_t NacTimerReset = 16'd512;
  localparam timer_t ReplayTimerReset = 16'd1024;
  localparam timer_t InitTimerReset = 16'd1024;
  localparam logic [LimitWidth-1:0] ReplayLimitReset = 4'd4;

  // AXI4-LITE
  typedef struct packed {
    logic [AxilAddrWidth-1:0] addr;
    logic [2:0]               prot;
  } axil_ax_t;

  typedef struct packed {
    logic [AxilDataWidth-1:0]   data;
    logic [AxilDataWidth/8-1:0] strb;
  } axil_w_t;

  typedef struct packed {
    axil_ax_t aw;
    logic     aw_valid;
    axil_w_t  w;
    logic     w_valid;
    logic     b_ready;
    axil_ax_t ar;
    logic     ar_valid;
    logic     r_ready;
  } axil_req_t;

  typedef struct packed {
    logic                     aw_ready;
    logic                     w_ready;
    logic [1:0]               b_resp;
    logic                     b_valid;
    logic                     ar_ready;
    logic [AxilDataWidth-1:0] r_data;
    logic [1:0]               r_resp;
    logic                     r_valid;
  } axil_rsp_t;

  // UNIT-TO-UNIT RECORDS
  // Settings from the register file, held while the block is enabled
  typedef struct packed {
    logic                  enable;
    logic                  auto_restart;
    bytes_t                max_payload;   // 8 to 256, multiple of 8
    logic [4:0]            afc_frames;    // 1 to 16
    timer_t                afc_timer;     // 1 to 65,535
    timer_t                afc_refresh;
    timer_t                nac_timer;
    timer_t                replay_timer;
    timer_t                init_timer;
    logic [LimitWidth-1:0] replay_limit;  // 1 to 15
  } link_cfg_t;

  // Good control word taken by the receiver, one cycle wide
  typedef struct packed {
    logic    afc;
    logic    nac;
    logic    init;
    seq_t    seq;       // AFC acknowledged, NAC expected
    credit_t limit;     // AFC
    credit_t buf_size;  // INIT
    logic    heard;     // INIT
    phase_t  phase;     // INIT
    phase_t  echo;      // INIT and AFC
  } rx_ctrl_t;

  // Control words the sender is asked to send, held until sent
  typedef struct packed {
    logic    init;
    logic    nac;
    logic    afc;
    logic    heard;      // INIT
    credit_t buf_size;   // INIT
    seq_t    nac_seq;    // expected receive number
    seq_t    afc_seq;    // last number accepted in order
    credit_t afc_limit;
    phase_t  phase;      // INIT
    phase_t  echo;       // INIT and AFC, kept peer phase
  } ctrl_req_t;

  // Counter and cause events, one field per counter, each from one unit
  typedef struct packed {
    logic       frame_sent;
    logic       frame_replayed;
    logic       replay_start;
    logic       frame_committed;
    logic       crc_error;
    logic       frame_error;
    logic       seq_error;
    logic       duplicate;
    logic       ctrl_error;
    logic       nac_sent;
    logic       nac_received;
    logic       afc_sent;
    logic       afc_received;
    logic       protocol_error;
    logic [6:0] tx_discard_frames;  // frame table emptied at link down
    logic       tx_discard_packet;  // upper packet cut or ended upstream
    logic       rx_discard_frame;   // receiver, frame dropped
    logic       rx_discard_tail;    // delivery, committed frame dropped
    logic       rx_discard_packet;  // delivery, upper packet ended early
    logic       link_init;
    logic       link_up;
    logic       link_down;
  } link_events_t;

  // Status fields read through the register file
  typedef struct packed {
    link_state_e state;
    down_cause_e down_cause;
    logic [7:0]  unacked;
    logic [7:0]  table_count;
    logic [3:0]  replays_no_progress;
    credit_t     credit_left;
    credit_t     credit_limit;
    seq_t        next_seq;
    seq_t        oldest_seq;
    seq_t        expected_seq;
    credit_t     peer_buf_size;
  } link_status_t;

  // CRC
  // Both CRCs are linear, so a word's step is the state's terms XOR the data's
  // terms. The data terms can then be formed a stage ahead of the feedback.
  localparam logic [31:0] Crc32Poly = 32'h04C1_1DB7;
  localparam logic [31:0] Crc32Init = 32'hFFFF_FFFF;
  localparam logic [15:0] Crc16Poly = 16'h1021;
  localparam logic [15:0] Crc16Init = 16'hFFFF;

  // CRC-32 of one word from a zero state
  function automatic logic [31:0] crc32_data_terms(input logic [WordWidth-1:0] data);
    logic [31:0] crc;
    crc = '0;
    for (int i = WordWidth - 1; i >= 0; i--) begin
      crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ data[i]) ? Crc32Poly : 32'h0);
    end
    return crc;
  endfunction

  // CRC-32 state after one zero word
  function automatic logic [31:0] crc32_state_terms(input logic [31:0] state);
    logic [31:0] crc;
    crc = state;
    for (int i = 0; i < WordWidth; i++) begin
      crc = {crc[30:0], 1'b0} ^ (crc[31] ? Crc32Poly : 32'h0);
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc32_word(input logic [31:0] state,
                                             input logic [WordWidth-1:0] data);
    return crc32_state_terms(state) ^ crc32_data_terms(data);
  endfunction

  // CRC-16 over bits 63:16 of a control word
  function automatic logic [15:0] crc16_ctrl(input logic [WordWidth-1:0] word);
    logic [15:0] crc;
    crc = Crc16Init;
    for (int i = WordWidth - 1; i >= 16; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ word[i]) ? Crc16Poly : 16'h0);
    end
    return crc;
  endfunction

  // WORD BUILDERS
  function automatic logic [WordWidth-1:0] start_word(input start_fields_t fields);
    logic [WordWidth-1:0] word;
    logic [7:0] count_less_one;
    count_less_one = 8'(fields.bytes - 9'd1);
    word = '0;
    word[TypeLsb+:8] = TypeStart;
    word[SeqLsb+:SeqWidth] = fields.seq;
    word[CountLsb+:8] = count_less_one;
    word[FirstBit] = fields.first;
    word[LastBit] = fields.last;
    return word;
  endfunction

  function automatic logic [WordWidth-1:0] end_word(input logic [31:0] crc);
    logic [WordWidth-1:0] word;
    word = '0;
    word[TypeLsb+:8] = TypeEnd;
    word[31:0] = crc;
    return word;
  endfunction

  // Control word with its CRC-16 filled in
  function automatic logic [WordWidth-1:0] seal_ctrl(input logic [WordWidth-1:0] body);
    logic [WordWidth-1:0] word;
    word = body;
    word[15:0] = crc16_ctrl(body);
    return word;
  endfunction

  function automatic logic [WordWidth-1:0] afc_body(input seq_t seq, input credit_t limit,
                                                    input phase_t echo);
    logic [WordWidth-1:0] word;
    word = '0;
    word[TypeLsb+:8] = TypeAfc;
    word[SeqLsb+:SeqWidth] = seq;
    word[LimitLsb+:CreditWidth] = limit;
    word[EchoLsb+:PhaseWidth] = echo;
    return word;
  endfunction

  function automatic logic [WordWidth-1:0] nac_body(input seq_t seq);
    logic [WordWidth-1:0] word;
    word = '0;
    word[TypeLsb+:8] = TypeNac;
    word[SeqLsb+:SeqWidth] = seq;
    return word;
  endfunction

  function automatic logic [WordWidth-1:0] init_body(input credit_t buf_size, input logic heard,
                                                     input phase_t phase, input phase_t echo);
    logic [WordWidth-1:0] word;
    word = '0;
    word[TypeLsb+:8] = TypeInit;
    word[BufSizeLsb+:CreditWidth] = buf_size;
    word[HeardBit] = heard;
    word[PhaseLsb+:PhaseWidth] = phase;
    word[EchoLsb+:PhaseWidth] = heard ? echo : '0;
    return word;
  endfunction

  // Payload words of a frame of the given bytes
  function automatic frame_words_t frame_words(input bytes_t bytes);
    return frame_words_t'((bytes + 9'd7) >> 3);
  endfunction

  // Credit charged for a frame
  function automatic credit_t frame_charge(input bytes_t bytes);
    credit_t words;
    words = credit_t'(frame_words(bytes));
    return (words < credit_t'(MinCharge)) ? credit_t'(MinCharge) : words;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
