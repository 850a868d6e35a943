// Shared sizes, wire formats and unit-to-unit records of the host transport engine.
package mo_pkg;

  // Constants here serve every unit, the proofs and the software header, and
  // no single build uses all of them.
  // verilator lint_off UNUSEDPARAM

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumQueues;      // submission and completion queues, 1 to 32
    int unsigned NumTags;        // task tags, 4 to 256
    int unsigned NumGrants;      // grant table entries
    int unsigned GrantsPerTag;   // outstanding grants per tag, 1 to 4
    int unsigned NumTmSlots;     // task management slots, last one for escalation
    int unsigned PrefetchDepth;  // prefetched descriptors
    int unsigned DoutBufBytes;   // Data Out buffer
    int unsigned DinBufBytes;    // Data In write buffer
    int unsigned AxiReads;       // AXI reads outstanding
    int unsigned AxiWrites;      // AXI writes outstanding
  } mo_cfg_t;

  localparam mo_cfg_t MoDefaultCfg = '{
      NumQueues: 32,
      NumTags: 256,
      NumGrants: 32,
      GrantsPerTag: 4,
      NumTmSlots: 8,
      PrefetchDepth: 8,
      DoutBufBytes: 8192,
      DinBufBytes: 1024,
      AxiReads: 16,
      AxiWrites: 16
  };

  localparam mo_cfg_t MoSmallCfg = '{
      NumQueues: 2,
      NumTags: 4,
      NumGrants: 2,
      GrantsPerTag: 2,
      NumTmSlots: 8,
      PrefetchDepth: 8,
      DoutBufBytes: 8192,
      DinBufBytes: 1024,
      AxiReads: 16,
      AxiWrites: 16
  };

  // WIDTHS
  localparam int unsigned TagWidth = 8;
  localparam int unsigned QueueIdWidth = 5;
  localparam int unsigned QueuePtrWidth = 12;
  localparam int unsigned QueueSizeWidth = 13;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned PrefetchIdxWidth = 3;
  localparam int unsigned LenWidth = 32;
  localparam int unsigned AddrWidth = 64;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxilAddrWidth = 16;
  localparam int unsigned AxilDataWidth = 32;
  localparam int unsigned LinkDataWidth = 64;
  localparam int unsigned LinkKeepWidth = LinkDataWidth / 8;
  localparam int unsigned CmdIdWidth = 16;
  localparam int unsigned DoutSegWidth = 17;
  localparam int unsigned QryOpenSlots = 2;  // Query writes streaming or parked

  localparam int unsigned HeaderBytes = 32;
  localparam int unsigned HeaderBeats = HeaderBytes / (LinkDataWidth / 8);
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBeats = DescBytes / AxiStrbWidth;
  localparam int unsigned ListEntryBytes = 16;
  localparam int unsigned CplEntryBytes = 16;
  localparam logic [LenWidth-1:0] MaxTransferBytes = 32'h0200_0000;
  localparam int unsigned AxiBoundaryBytes = 4096;
  localparam int unsigned AxiMaxBurstBytes = 256;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [QueueIdWidth-1:0] qid_t;
  typedef logic [QueuePtrWidth-1:0] qptr_t;
  typedef logic [QueueSizeWidth-1:0] qsize_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CmdIdWidth-1:0] cmd_id_t;
  typedef logic [7:0] lun_t;

  // UPIU TRANSACTION TYPES (our own encoding, bit 5 set for device to host)
  typedef enum logic [5:0] {
    UpiuNopOut    = 6'h00,
    UpiuCommand   = 6'h01,
    UpiuDataOut   = 6'h02,
    UpiuTmReq     = 6'h04,
    UpiuQueryReq  = 6'h06,
    UpiuNopIn     = 6'h20,
    UpiuResponse  = 6'h21,
    UpiuDataIn    = 6'h22,
    UpiuTmResp    = 6'h24,
    UpiuQueryResp = 6'h26,
    UpiuRtt       = 6'h31,
    UpiuReject    = 6'h3f
  } upiu_type_e;

  // Header flags byte
  localparam int unsigned FlagRead = 0;
  localparam int unsigned FlagWrite = 1;
  localparam int unsigned FlagOverflow = 2;
  localparam int unsigned FlagUnderflow = 3;

  // LUN byte
  localparam int unsigned LunWlunBit = 7;

  // SCSI status
  localparam logic [7:0] ScsiGood = 8'h00;
  localparam logic [7:0] ScsiCheckCondition = 8'h02;
  localparam logic [7:0] ScsiBusy = 8'h08;

  // UTP response field: device values below 0x80, engine values from 0x80
  localparam logic [7:0] RespTargetSuccess = 8'h00;
  localparam logic [7:0] RespTargetFailure = 8'h01;
  localparam logic [7:0] RespRejected = 8'h80;
  localparam logic [7:0] RespAborted = 8'h81;
  localparam logic [7:0] RespDeviceLost = 8'h82;
  localparam logic [7:0] RespNotSent = 8'h83;
  localparam logic [7:0] RespNotFound = 8'h84;
  localparam logic [7:0] RespTimedOut = 8'h85;
  localparam logic [7:0] RespInvalid = 8'h86;

  // Task management functions and service responses
  localparam logic [7:0] TmAbortTask = 8'h01;
  localparam logic [7:0] TmClearTaskSet = 8'h04;
  localparam logic [7:0] TmLuReset = 8'h08;
  localparam logic [7:0] TmTargetReset = 8'h10;
  localparam logic [7:0] TmQueryTask = 8'h80;
  localparam logic [7:0] TmFunctionComplete = 8'h00;
  localparam logic [7:0] TmFunctionNotSupported = 8'h04;
  localparam logic [7:0] TmFunctionFailed = 8'h05;
  localparam logic [7:0] TmFunctionSucceeded = 8'h08;
  localparam logic [7:0] TmIncorrectLun = 8'h09;

  // UPIU HEADER (byte 0 in bits 7:0, beat k in bits 64k+63:64k)
  typedef struct packed {
    logic [31:0] word5;      // bytes 28-31
    logic [31:0] word4;      // bytes 24-27, TM input parameter 3
    logic [31:0] word3;      // bytes 20-23, RTT count, TM parameter 2
    logic [31:0] word2;      // bytes 16-19, buffer offset, TM parameter 1
    logic [31:0] word1;      // bytes 12-15, expected length or residual
    logic [31:0] seg_len;    // bytes 8-11, data segment length
    logic [7:0]  status;     // byte 7
    logic [7:0]  response;   // byte 6
    logic [7:0]  reserved5;  // byte 5
    logic [7:0]  func;       // byte 4, TM or Query function
    tag_t        task_tag;   // byte 3
    lun_t        lun;        // byte 2
    logic [7:0]  flags;      // byte 1
    logic [1:0]  reserved0;
    logic [5:0]  upiu_type;  // byte 0
  } upiu_hdr_t;

  // DESCRIPTOR (64 bytes, byte 0 in bits 7:0)
  typedef enum logic [1:0] {
    DescScsi  = 2'd0,
    DescQuery = 2'd1,
    DescNop   = 2'd2,
    DescBad   = 2'd3
  } desc_kind_e;

  typedef enum logic [1:0] {
    DirNone  = 2'd0,
    DirRead  = 2'd1,
    DirWrite = 2'd2,
    DirBad   = 2'd3
  } dir_e;

  typedef struct packed {
    logic [127:0] reserved48;  // bytes 48-63
    addr_t        resp_addr;   // bytes 40-47
    addr_t        list_addr;   // bytes 32-39
    logic [127:0] opaque;      // bytes 16-31, CDB or Query fields
    logic [23:0]  reserved13;  // bytes 13-15
    logic [7:0]   query_func;  // byte 12
    logic [15:0]  resp_len;    // bytes 10-11
    logic [15:0]  list_count;  // bytes 8-9
    len_t         exp_len;     // bytes 4-7
    cmd_id_t      cmd_id;      // bytes 2-3
    lun_t         lun;         // byte 1
    logic [3:0]   reserved0;
    dir_e         dir;
    desc_kind_e   kind;        // byte 0
  } desc_t;

  // SCATTER LIST ENTRY (16 bytes)
  typedef struct packed {
    logic [31:0] reserved;  // bytes 12-15
    len_t        len;       // bytes 8-11, at least 1
    addr_t       addr;      // bytes 0-7
  } list_entry_t;

  // COMPLETION ENTRY (16 bytes, one AXI beat)
  typedef enum logic [2:0] {
    CplCommand = 3'd0,
    CplTaskMgmt = 3'd1,
    CplEvent = 3'd2
  } cpl_kind_e;

  typedef struct packed {
    len_t        residual;       // bytes 12-15
    logic [15:0] reserved10;     // bytes 10-11
    logic [7:0]  flags;          // byte 9, overflow and underflow
    logic [7:0]  error;          // byte 8, engine error code
    logic [7:0]  response;       // byte 7, UTP response
    logic [7:0]  status;         // byte 6, SCSI status
    logic [3:0]  reserved_head;
    qptr_t       sq_head;        // bytes 4-5
    logic [3:0]  reserved3;
    cpl_kind_e   kind;
    logic        phase;          // byte 3
    logic [2:0]  reserved2;
    qid_t        sq_id;          // byte 2
    cmd_id_t     cmd_id;         // bytes 0-1
  } cpl_entry_t;

  // ENGINE ERROR CODES
  typedef enum logic [7:0] {
    ErrNone          = 8'h00,
    ErrDescLength    = 8'h01,
    ErrDescDir       = 8'h02,
    ErrDescList      = 8'h03,
    ErrDescKind      = 8'h04,
    ErrDescQuery     = 8'h05,
    ErrRxDir         = 8'h10,
    ErrRxOffset      = 8'h11,
    ErrRxLength      = 8'h12,
    ErrRxZeroLength  = 8'h13,
    ErrRxGrantLimit  = 8'h14,
    ErrRxMalformed   = 8'h15,
    ErrRxAnswerKind  = 8'h16,
    ErrRxUnknownType = 8'h17,
    ErrRxRttAborting = 8'h18,
    ErrAxiData       = 8'h20,
    ErrAxiList       = 8'h21,
    ErrAxiDesc       = 8'h22,
    ErrAxiCpl        = 8'h23,
    ErrDoutPadded    = 8'h24,
    ErrListEntry     = 8'h25,
    ErrDoorbell      = 8'h40,
    ErrTmBusy        = 8'h41,
    ErrTmTimeout     = 8'h42,
    ErrDeviceLost    = 8'h43,
    ErrCmdTimeout    = 8'h44
  } err_code_e;

  // Error log event, sent by any unit to the register block
  typedef struct packed {
    err_code_e   code;
    logic        tag_valid;
    tag_t        tag;
    logic [15:0] info;
  } err_ev_t;

  // Error event sources at the register block
  localparam int unsigned ErrSrcSqf = 0;
  localparam int unsigned ErrSrcRx = 1;
  localparam int unsigned ErrSrcDma = 2;
  localparam int unsigned ErrSrcCpl = 3;
  localparam int unsigned ErrSrcRtt = 4;
  localparam int unsigned NumErrSrc = 5;

  // Error on one tag, sent to recovery, which keeps the first
  typedef struct packed {
    tag_t      tag;
    err_code_e code;
  } tag_err_t;

  // AXI4 MANAGER
  typedef logic [AxiIdWidth-1:0] axi_id_t;

  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t                 id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [2:0] AxiSize16 = 3'd4;

  // AXI4-LITE SUBORDINATE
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

  // REGISTER BLOCK OUTPUTS
  typedef struct packed {
    addr_t      base;
    qsize_t     size;    // entries, 2 to 4096
    logic       enable;
    qid_t       cq_id;
    logic [7:0] weight;  // 1 to 255
  } sq_cfg_t;

  typedef struct packed {
    addr_t       base;
    qsize_t      size;
    logic        enable;
    logic        irq_enable;
    logic [7:0]  coalesce_count;  // 1 to 255
    logic [15:0] coalesce_time;   // units of 16 cycles, 0 for no timer
  } cq_cfg_t;

  typedef struct packed {
    logic                    enable;
    logic [TagWidth:0]       tag_limit;     // 1 to NumTags
    logic [DoutSegWidth-1:0] max_dout_seg;  // bytes, multiple of 8, 64 to 65,536
    logic [2:0]              grant_limit;   // 1 to GrantsPerTag
    qid_t                    tm_cq;         // CQ for task management entries and causes
    logic [15:0]             tick_cycles;   // timer tick, 256 to 65,535 cycles
    logic [14:0]             cmd_timeout;   // ticks, 0 for no command timeout
    logic [14:0]             tm_timeout;    // ticks, 1 to 32,767
  } glb_cfg_t;

  // DESCRIPTOR FETCH
  typedef struct packed {
    addr_t                       addr;  // 64-byte aligned, 4 beats
    logic [PrefetchIdxWidth-1:0] slot;
  } desc_rd_req_t;

  typedef struct packed {
    logic [PrefetchIdxWidth-1:0] slot;
    logic [1:0]                  beat;
    logic [AxiDataWidth-1:0]     data;
    logic                        err;
  } desc_rd_rsp_t;

  // Checked descriptor, fetcher to tag allocator
  typedef struct packed {
    qid_t      sq_id;
    desc_t     desc;
    err_code_e error;
  } sqe_t;

  // ALLOCATION RECORD, broadcast to every per-tag table in one handshake
  typedef struct packed {
    tag_t        tag;
    qid_t        sq_id;
    desc_kind_e  kind;
    dir_e        dir;
    lun_t        lun;
    cmd_id_t     cmd_id;
    len_t        exp_len;
    addr_t       list_addr;
    logic [15:0] list_count;
    addr_t       resp_addr;
    logic [15:0] resp_len;
    err_code_e   error;       // descriptor check result, nonzero never reaches the link
  } alloc_t;

  // Context SRAM read by the transmit builder
  typedef struct packed {
    desc_kind_e   kind;
    dir_e         dir;
    lun_t         lun;
    len_t         exp_len;
    logic [7:0]   query_func;
    logic [127:0] opaque;
  } ctx_t;

  // RECEIVE SIDE RECORDS
  typedef struct packed {
    tag_t tag;
    lun_t lun;
    len_t offset;
    len_t count;
  } grant_t;

  typedef enum logic [0:0] {
    DinData = 1'b0,     // Data In payload into the scatter list
    DinRespBuf = 1'b1   // whole answer UPIU into the response buffer
  } din_kind_e;

  typedef struct packed {
    din_kind_e kind;
    tag_t      tag;
    len_t      offset;  // transfer offset, 0 for the response buffer
    len_t      length;  // bytes that follow on the beat channel
  } din_hdr_t;

  typedef struct packed {
    logic [LinkDataWidth-1:0] data;
    logic [LinkKeepWidth-1:0] keep;
    logic                     last;
  } link_beat_t;

  // Device answer for a command tag, sent after the packet's last beat
  typedef struct packed {
    tag_t       tag;
    upiu_type_e upiu_type;
    logic [7:0] status;
    logic [7:0] response;
    logic [7:0] flags;
    len_t       residual;
  } answer_t;

  // TASK MANAGEMENT
  localparam int unsigned EscSlot = 7;  // the last slot belongs to escalation
  localparam int unsigned TmSeqWidth = TagWidth - SlotWidth;

  typedef logic [TmSeqWidth-1:0] tm_seq_t;

  // Slot result, kept in the slot's status register
  typedef enum logic [2:0] {
    TmOutNone       = 3'd0,
    TmOutDevice     = 3'd1,  // device answered, service response valid
    TmOutNotFound   = 3'd2,
    TmOutRejected   = 3'd3,
    TmOutTimedOut   = 3'd4,
    TmOutDeviceLost = 3'd5,
    TmOutInvalid    = 3'd6
  } tm_outcome_e;

  // Slot request fields, register block to recovery
  typedef struct packed {
    logic [7:0] func;
    lun_t       lun;
    qid_t       sq_id;   // Abort Task and Query Task
    cmd_id_t    cmd_id;  // Abort Task and Query Task
  } tm_slot_req_t;

  // Slot state, recovery to register block
  typedef struct packed {
    logic         busy;          // also set while no sequence number is free
    tm_outcome_e  outcome;       // result of the last request
    logic [7:0]   service_resp;
    tm_slot_req_t req;           // request in progress or last, read back for the escalation slot
  } tm_slot_status_t;

  // Task Management Request UPIU, recovery to transmit builder
  typedef struct packed {
    tag_t       task_tag;    // sequence number in bits 7:3, slot in bits 2:0
    logic [7:0] func;
    lun_t       lun;         // header byte 2 and parameter 1
    tag_t       target_tag;  // parameter 2, Abort Task and Query Task
  } tm_req_t;

  // Task Management Response or Reject of a request, receive parser to recovery
  typedef struct packed {
    slot_t      slot;
    tm_seq_t    seq;
    logic       rejected;
    logic [7:0] service_resp;
  } tm_resp_t;

  // Task management completion entry, recovery to completion writer
  typedef struct packed {
    slot_t      slot;
    logic [7:0] func;
    qid_t       sq_id;
    cmd_id_t    cmd_id;
    logic [7:0] response;  // service response or engine outcome code
  } tm_cpl_t;

  // Interrupt causes
  localparam int unsigned CauseError = 0;
  localparam int unsigned CauseFatal = 1;
  localparam int unsigned CauseHalt = 2;
  localparam int unsigned CauseTm = 3;
  localparam int unsigned NumCauses = 4;

  // DATA OUT
  typedef struct packed {
    tag_t tag;
    len_t offset;
    len_t length;
  } dout_rd_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;    // packed from byte 0
    logic [4:0]              nbytes;  // 1 to 16 valid bytes
    logic                    last;    // last beat of the request
    logic                    err;     // bytes are zero, read failed
  } dout_rd_data_t;

  typedef struct packed {
    tag_t tag;
    lun_t lun;
    len_t offset;
    len_t length;
    logic query;        // data of a Query write, sent behind its parked header
    logic discard;      // Query write not sent, no beats follow
    logic read_failed;  // discarded because its data read failed
  } dout_seg_t;

  typedef struct packed {
    logic [LinkDataWidth-1:0] data;
    logic                     last;
  } dout_beat_t;

  // RETIRE AND COMPLETION
  typedef enum logic [1:0] {
    AnsDevice = 2'd0,     // device answer, record holds status
    AnsAborted = 2'd1,    // answered by a task management result
    AnsDeviceLost = 2'd2,
    AnsNotSent = 2'd3     // descriptor failed its checks
  } ans_src_e;

  typedef struct packed {
    tag_t      tag;
    qid_t      sq_id;
    cmd_id_t   cmd_id;
    ans_src_e  source;
    err_code_e error;
  } retire_t;

  typedef struct packed {
    addr_t                   addr;
    logic [AxiDataWidth-1:0] data;
  } cpl_wr_req_t;

  // Tag error sources at recovery
  localparam int unsigned TagErrSrcRx = 0;
  localparam int unsigned TagErrSrcDma = 1;
  localparam int unsigned TagErrSrcRtt = 2;
  localparam int unsigned NumTagErrSrc = 3;

  // verilator lint_on UNUSEDPARAM

endpackage
