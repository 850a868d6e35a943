package tb_top_pkg;

  // SIZES
  localparam int HeaderBytes = 32;
  localparam int DescBytes = 64;
  localparam int ScatterEntryBytes = 16;
  localparam int CplBytes = 16;
  localparam int MaxQueues = 32;

  // UPIU TRANSACTION TYPES
  localparam bit [7:0] TypeNopOut = 8'h00;
  localparam bit [7:0] TypeCommand = 8'h01;
  localparam bit [7:0] TypeDataOut = 8'h02;
  localparam bit [7:0] TypeTmRequest = 8'h04;
  localparam bit [7:0] TypeQueryRequest = 8'h06;
  localparam bit [7:0] TypeNopIn = 8'h20;
  localparam bit [7:0] TypeResponse = 8'h21;
  localparam bit [7:0] TypeDataIn = 8'h22;
  localparam bit [7:0] TypeTmResponse = 8'h24;
  localparam bit [7:0] TypeQueryResponse = 8'h26;
  localparam bit [7:0] TypeRtt = 8'h31;
  localparam bit [7:0] TypeReject = 8'h3F;

  // HEADER FLAGS AND LUN
  localparam bit [7:0] FlagOverflow = 8'h04;
  localparam bit [7:0] FlagUnderflow = 8'h08;
  localparam int LunWlunBit = 7;

  // SCSI
  localparam bit [7:0] ScsiGood = 8'h00;
  localparam bit [7:0] ScsiCheckCondition = 8'h02;
  localparam bit [7:0] ScsiBusy = 8'h08;
  localparam bit [7:0] OpTestUnitReady = 8'h00;
  localparam bit [7:0] OpRead10 = 8'h28;
  localparam bit [7:0] OpWrite10 = 8'h2A;
  localparam bit [7:0] OpVerify10 = 8'h2F;
  localparam bit [7:0] SenseMediumError = 8'h03;
  localparam bit [7:0] SenseIllegalRequest = 8'h05;

  // ENGINE RESPONSE VALUES
  localparam bit [7:0] ResponseRejected = 8'h80;
  localparam bit [7:0] ResponseNotSent = 8'h83;

  // DESCRIPTOR
  localparam bit [1:0] KindScsi = 2'd0;
  localparam bit [1:0] DirNone = 2'd0;
  localparam bit [1:0] DirRead = 2'd1;
  localparam bit [1:0] DirWrite = 2'd2;

  // REGISTERS
  localparam bit [15:0] RegId = 16'h0000;
  localparam bit [15:0] RegVersion = 16'h0004;
  localparam bit [15:0] RegCaps = 16'h0008;
  localparam bit [15:0] RegCtrl = 16'h0010;
  localparam bit [15:0] RegStatus = 16'h0014;
  localparam bit [15:0] RegTagLimit = 16'h0018;
  localparam bit [15:0] RegDoutSeg = 16'h001C;
  localparam bit [15:0] RegGrantLimit = 16'h0020;
  localparam bit [15:0] RegTmCq = 16'h0024;
  localparam bit [15:0] RegErrCount = 16'h0030;
  localparam bit [15:0] RegErrLog = 16'h0034;
  localparam bit [15:0] RegErrLost = 16'h0038;
  localparam bit [15:0] RegLateCount = 16'h003C;
  localparam bit [15:0] SqRegs = 16'h1000;
  localparam bit [15:0] CqRegs = 16'h2000;
  localparam bit [15:0] QueueStride = 16'h0040;
  localparam bit [15:0] QBaseLo = 16'h00;
  localparam bit [15:0] QBaseHi = 16'h04;
  localparam bit [15:0] QSize = 16'h08;
  localparam bit [15:0] QCtrl = 16'h0C;
  localparam bit [15:0] QDoorbell = 16'h10;
  localparam bit [15:0] QPointer = 16'h14;
  localparam bit [31:0] IdValue = 32'h4D4F_5546;
  localparam bit [31:0] VersionValue = 32'h0001_0001;

  typedef enum int {PlanGood, PlanCheck, PlanBusy, PlanReject} plan_e;

  typedef class tb_axi_error;
  typedef class tb_cfg;
  typedef class tb_mem;
  typedef class tb_device;
  typedef class tb_perf_monitor;
  typedef class tb_turn_monitor;
  typedef class tb_link_run;

  // Shared with the bus and link models
  tb_cfg g_cfg;
  tb_mem g_mem;
  tb_device g_device;
  bit [MaxQueues-1:0] g_irq_allowed;
  tb_perf_monitor g_perf_monitor;
  tb_link_run g_link_run;                    // plain build only

  `include "tb_rng.svh"
  `include "tb_log.svh"
  `include "tb_cov.svh"
  `include "tb_axi_error.svh"
  `include "tb_cfg.svh"
  `include "tb_mem.svh"
  `include "tb_upiu.svh"
  `include "tb_desc.svh"
  `include "tb_sg_entry.svh"
  `include "tb_cpl.svh"
  `include "tb_cmd.svh"
  `include "tb_dev_task.svh"
  `include "tb_device.svh"
  `include "tb_link_run.svh"
  `include "tb_axi_burst.svh"
  `include "tb_axil_drv.svh"
  `include "tb_model.svh"
  `include "tb_host.svh"
  `include "tb_tests.svh"
  `include "tb_tm_tests.svh"
  `include "tb_perf_monitor.svh"
  `include "tb_turn_monitor.svh"
  `include "tb_perf.svh"

endpackage
