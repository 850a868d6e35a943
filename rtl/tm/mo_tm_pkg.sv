// Types shared by the recovery unit's slots, walk and escalation.
package mo_tm_pkg;

  import mo_pkg::*;

  // WALK CRITERIA
  typedef enum logic [1:0] {
    WalkNone   = 2'd0,
    WalkTask   = 2'd1,  // Abort Task and Query Task, by SQ and command identifier
    WalkLun    = 2'd2,  // LU Reset and Clear Task Set, sent SCSI commands of one LUN byte
    WalkTarget = 2'd3   // Target Reset, every sent command
  } walk_kind_e;

  typedef struct packed {
    walk_kind_e kind;
    lun_t       lun;
    qid_t       sq_id;
    cmd_id_t    cmd_id;
    logic       own_valid;  // escalation scopes its own tag, sent or not
    tag_t       own_tag;
  } walk_crit_t;

  // ESCALATION LADDER
  typedef enum logic [1:0] {
    StepAbort  = 2'd0,
    StepLun    = 2'd1,
    StepTarget = 2'd2
  } esc_step_e;

  // FUNCTION DECODE
  function automatic logic tm_func_known(input logic [7:0] func);
    return func == TmAbortTask || func == TmClearTaskSet || func == TmLuReset ||
        func == TmTargetReset || func == TmQueryTask;
  endfunction

  // Every known function but Query Task marks its scope aborting.
  function automatic logic tm_func_aborts(input logic [7:0] func);
    return func == TmAbortTask || func == TmClearTaskSet || func == TmLuReset ||
        func == TmTargetReset;
  endfunction

  function automatic walk_kind_e tm_walk_kind(input logic [7:0] func);
    walk_kind_e kind;
    case (func)
      TmAbortTask, TmQueryTask: kind = WalkTask;
      TmClearTaskSet, TmLuReset: kind = WalkLun;
      TmTargetReset: kind = WalkTarget;
      default: kind = WalkNone;
    endcase
    return kind;
  endfunction

  function automatic logic tm_success(input logic [7:0] service_resp);
    return service_resp == TmFunctionComplete || service_resp == TmFunctionSucceeded;
  endfunction

  // Entry response byte of a result
  function automatic logic [7:0] tm_entry_resp(input tm_outcome_e outcome,
                                               input logic [7:0] service_resp);
    logic [7:0] resp;
    case (outcome)
      TmOutDevice: resp = service_resp;
      TmOutNotFound: resp = RespNotFound;
      TmOutRejected: resp = RespRejected;
      TmOutTimedOut: resp = RespTimedOut;
      TmOutDeviceLost: resp = RespDeviceLost;
      TmOutInvalid: resp = RespInvalid;
      default: resp = 8'h00;
    endcase
    return resp;
  endfunction

endpackage
