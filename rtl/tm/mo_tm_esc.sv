// Timeout escalation: picks an expired tag and runs its ladder on the last slot.
module mo_tm_esc
  import mo_pkg::*;
  import mo_tm_pkg::*;
#(
    parameter int unsigned NumTags = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Candidates
    input logic       [NumTags-1:0] ready_i,
    input desc_kind_e               kind_i  [NumTags],
    input lun_t                     lun_i   [NumTags],
    input qid_t                     sq_id_i [NumTags],
    input cmd_id_t                  cmd_id_i[NumTags],

    // Escalation slot
    input  logic                       fatal_i,
    input  logic                       slot_idle_i,
    input  logic                       slot_none_free_i,
    input  logic                       slot_result_i,
    input  tm_outcome_e                slot_outcome_i,
    input  logic         [        7:0] slot_service_i,
    input  logic                       own_pending_i,     // own tag still in scope and unanswered
    input  logic                       own_open_i,        // own tag live and unanswered
    output logic                       doorbell_o,
    output logic                       hold_o,            // doorbell may ring, own tag not checked
    output tm_slot_req_t               req_o,
    output logic                       own_valid_o,
    output tag_t                       own_tag_o,
    output logic         [NumTags-1:0] own_hot_o,
    output logic                       busy_o,

    // Device-lost verdict, one cycle
    output logic lost_o
);

  typedef struct packed {
    desc_kind_e kind;
    lun_t       lun;
    qid_t       sq_id;
    cmd_id_t    cmd_id;
  } esc_field_t;

  typedef enum logic [1:0] {
    EscIdle = 2'd0,
    EscRing = 2'd1,
    EscRun  = 2'd2
  } esc_state_e;

  // PICKER
  esc_field_t               fields      [NumTags];
  logic                     pick_valid;
  tag_t                     pick_tag;
  esc_field_t               pick_fields;
  logic                     take;
  logic       [NumTags-1:0] pick_onehot;

  for (genvar t = 0; t < NumTags; t++) begin : gen_field
    assign fields[t] = '{
            kind: kind_i[t],
            lun: lun_i[t],
            sq_id: sq_id_i[t],
            cmd_id: cmd_id_i[t]
        };
  end

  esc_state_e state_q;

  assign take = state_q == EscIdle && slot_idle_i && !fatal_i;

  mo_tm_retire #(
      .NumTags(NumTags),
      .field_t(esc_field_t)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready_i),
      .fields_i     (fields),
      .take_i       (take),
      .pick_valid_o (pick_valid),
      .pick_tag_o   (pick_tag),
      .pick_onehot_o(pick_onehot),
      .pick_fields_o(pick_fields)
  );

  // LADDER
  esc_step_e               step_q;
  tag_t                    tag_q;
  logic      [NumTags-1:0] tag_hot_q;
  lun_t                    lun_q;
  qid_t                    sq_id_q;
  cmd_id_t                 cmd_id_q;
  logic                    lost_q;
  logic                    ring;
  logic                    non_success;

  // The escalated tag can be answered and freed, and its number given to
  // another command, while the ladder waits for the slot. A sticky mark ends
  // the ladder then, so a later step never scopes the new command.
  logic                    ended_q;
  logic                    own_ended;

  assign own_ended = ended_q || !own_open_i;
  assign ring = state_q == EscRing && slot_idle_i && !slot_none_free_i && !own_ended;
  assign non_success = slot_outcome_i == TmOutRejected || slot_outcome_i == TmOutTimedOut
      || (slot_outcome_i == TmOutDevice && !tm_success(
      slot_service_i
  ));

  // The device-lost step posts no entry, so the ladder ends with the verdict.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= EscIdle;
      step_q   <= StepAbort;
      tag_q    <= '0;
      tag_hot_q <= '0;
      lun_q    <= '0;
      sq_id_q  <= '0;
      cmd_id_q <= '0;
      lost_q   <= 1'b0;
    end else begin
      lost_q <= 1'b0;
      case (state_q)
        EscIdle: begin
          if (pick_valid && take) begin
            state_q  <= EscRing;
            tag_q    <= pick_tag;
            tag_hot_q <= pick_onehot;
            lun_q    <= pick_fields.lun;
            sq_id_q  <= pick_fields.sq_id;
            cmd_id_q <= pick_fields.cmd_id;
            step_q   <= (pick_fields.kind == DescScsi) ? StepAbort : StepTarget;
          end
        end
        EscRing: begin
          // With every sequence number held by a timed-out request the ladder
          // can't go on, so the device is declared lost.
          if (own_ended) begin
            state_q <= EscIdle;
          end else if (ring) begin
            state_q <= EscRun;
          end else if (slot_idle_i && slot_none_free_i) begin
            state_q <= EscIdle;
            lost_q  <= 1'b1;
          end
        end
        EscRun: begin
          if (slot_result_i) begin
            state_q <= EscIdle;
            if (non_success && own_pending_i) begin
              case (step_q)
                StepAbort: begin
                  state_q <= EscRing;
                  step_q  <= StepLun;
                end
                StepLun: begin
                  state_q <= EscRing;
                  step_q  <= StepTarget;
                end
                default: lost_q <= 1'b1;
              endcase
            end
          end
        end
        default: state_q <= EscIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
    end else if (state_q == EscIdle) begin
      ended_q <= 1'b0;
    end else if (!own_open_i) begin
      ended_q <= 1'b1;
    end
  end

  // SLOT REQUEST
  logic [7:0] func;

  always_comb begin
    case (step_q)
      StepAbort: func = TmAbortTask;
      StepLun:   func = TmLuReset;
      default:   func = TmTargetReset;
    endcase
  end

  assign doorbell_o = ring;
  assign hold_o = state_q == EscRing && slot_idle_i && !slot_none_free_i;
  assign req_o = '{func: func, lun: lun_q, sq_id: sq_id_q, cmd_id: cmd_id_q};
  assign own_valid_o = state_q != EscIdle && !own_ended;
  assign own_tag_o = tag_q;
  assign own_hot_o = tag_hot_q;
  assign busy_o = state_q != EscIdle;
  assign lost_o = lost_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); result_running_a :
  assert property (slot_result_i |-> state_q == EscRun);
  pick_ready_a :
  assert property (pick_valid && take |-> ready_i[pick_tag[$clog2(NumTags)-1:0]]);
  lost_pulse_a :
  assert property (lost_o |=> !lost_o);
  ring_held_a :
  assert property (doorbell_o |-> hold_o);
  tag_hot_a :
  assert property (busy_o |-> tag_hot_q == (NumTags'(1) << tag_q[$clog2(NumTags)-1:0]));
`endif

endmodule
