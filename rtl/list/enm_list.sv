module enm_list
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_job_if.decoder job,
    enm_trace_if.list trace,
    enm_cand_if.list cand
);

  localparam int unsigned NumEntries = ListSize - 1;
  localparam logic [StepW-1:0] LastStep = StepW'(NumSteps - 1);
  localparam logic [StepW-1:0] FirstCandStep = StepW'(ConstraintLen - 1);
  localparam logic [RankW-1:0] LastLane = RankW'(ListSize - 1);

  typedef enum logic [2:0] {
    StIdle,
    StFwdStart,
    StFwdWait,
    StTraceStart,
    StTrace,
    StPresent,
    StVerdict
  } state_e;

  state_e state_q;

  logic job_take;
  logic path_next;
  logic job_end;

  // job and path registers
  logic [BufW-1:0] job_buf_q;
  logic [MaskW-1:0] job_mask_q;
  logic [RankW-1:0] lane_q;
  logic [RankW-1:0] parent_q;
  logic [CumW-1:0] path_cum_q;
  logic [StepW-1:0] start_step_q;
  logic [StateW-1:0] start_state_q;

  // candidate list
  logic list_clear;
  logic list_pop;
  logic offer_valid_q;
  logic [CumW-1:0] offer_cum_q;
  logic [RankW-1:0] offer_parent_q;
  logic [StepW-1:0] offer_step_q;
  logic [StateW-1:0] offer_state_q;
  logic head_valid;
  logic [CumW-1:0] head_cum;
  logic [RankW-1:0] head_parent;
  logic [StepW-1:0] head_step;
  logic [StateW-1:0] head_state;
  // the list contents are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumEntries-1:0] list_valid;
  logic [NumEntries-1:0][CumW-1:0] list_cum;
  /* verilator lint_on UNUSEDSIGNAL */

  // captured node
  logic node_valid_q;
  logic [StepW-1:0] node_step_q;
  logic [StateW-1:0] node_state_q;
  logic node_dec_q;
  logic [DiffW-1:0] node_diff_q;
  logic node_last_q;
  logic trace_end;

  logic present_done;

  // sequencing
  assign job.ready = (state_q == StIdle);
  assign job_take = job.valid && job.ready;

  assign trace.fwd_start = (state_q == StFwdStart) && trace.idle;
  assign trace.fwd_buf = job_buf_q;
  assign trace.fwd_mask = job_mask_q;
  assign trace.trace_start = (state_q == StTraceStart) && trace.idle;
  assign trace.trace_step = start_step_q;
  assign trace.trace_state = start_state_q;

  assign trace_end = node_valid_q && node_last_q;

  // a failed candidate with an entry left and a lane to spare starts the next path
  assign path_next = (state_q == StVerdict) && cand.crc_valid && !cand.crc_pass &&
      (lane_q != LastLane) && head_valid;
  assign job_end = (state_q == StVerdict) && cand.crc_valid && !path_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else begin
      case (state_q)
        StIdle: begin
          if (job_take) begin
            state_q <= StFwdStart;
          end
        end
        StFwdStart: begin
          if (trace.idle) begin
            state_q <= StFwdWait;
          end
        end
        StFwdWait: begin
          if (trace.fwd_done) begin
            state_q <= StTraceStart;
          end
        end
        StTraceStart: begin
          if (trace.idle) begin
            state_q <= StTrace;
          end
        end
        StTrace: begin
          if (trace_end) begin
            state_q <= StPresent;
          end
        end
        StPresent: begin
          if (present_done) begin
            state_q <= StVerdict;
          end
        end
        StVerdict: begin
          if (path_next) begin
            state_q <= StTraceStart;
          end else if (job_end) begin
            state_q <= StIdle;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_buf_q <= '0;
      job_mask_q <= '0;
      lane_q <= '0;
      parent_q <= '0;
      path_cum_q <= '0;
      start_step_q <= '0;
      start_state_q <= '0;
    end else if (job_take) begin
      job_buf_q <= job.buf_id;
      job_mask_q <= job.mask;
      lane_q <= '0;
      parent_q <= '0;
      path_cum_q <= '0;
      start_step_q <= LastStep;
      start_state_q <= '0;
    end else if (path_next) begin
      lane_q <= lane_q + 1'b1;
      parent_q <= head_parent;
      path_cum_q <= head_cum;
      start_step_q <= head_step;
      start_state_q <= head_state;
    end
  end

  // node capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_valid_q <= 1'b0;
    end else begin
      node_valid_q <= trace.node_valid && (state_q == StTrace);
    end
  end

  always_ff @(posedge clk) begin
    if (trace.node_valid) begin
      node_step_q  <= trace.node_step;
      node_state_q <= trace.node_state;
      node_dec_q   <= trace.node_dec;
      node_diff_q  <= trace.node_diff;
      node_last_q  <= trace.node_last;
    end
  end

  // offers take the competitor branch into the node
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else begin
      offer_valid_q <= node_valid_q && (node_step_q >= FirstCandStep) && (lane_q != LastLane);
    end
  end

  always_ff @(posedge clk) begin
    if (node_valid_q) begin
      offer_cum_q <= path_cum_q + CumW'(node_diff_q);
      offer_parent_q <= lane_q;
      offer_step_q <= node_step_q - 1'b1;
      offer_state_q <= {node_state_q[StateW-2:0], !node_dec_q};
    end
  end

  assign list_clear = job_take;
  assign list_pop   = path_next;

  enm_list_sort #(
      .NumEntries(NumEntries)
  ) u_sort (
      .clk(clk),
      .rst_n(rst_n),
      .clear(list_clear),
      .pop(list_pop),
      .ins_valid(offer_valid_q),
      .ins_cum(offer_cum_q),
      .ins_parent(offer_parent_q),
      .ins_step(offer_step_q),
      .ins_state(offer_state_q),
      .head_valid(head_valid),
      .head_cum(head_cum),
      .head_parent(head_parent),
      .head_step(head_step),
      .head_state(head_state),
      .entry_valid(list_valid),
      .entry_cum(list_cum)
  );

  // path buffer and presentation
  enm_list_pathbuf u_pathbuf (
      .clk(clk),
      .rst_n(rst_n),
      .path_begin(trace.trace_start),
      .path_lane(lane_q),
      .path_top(start_step_q),
      .path_parent(parent_q),
      .bit_valid(node_valid_q),
      .bit_step(node_step_q),
      .bit_value(node_state_q[StateW-1]),
      .present_start(trace_end),
      .present_done(present_done),
      .word_valid(cand.word_valid),
      .word_data(cand.word_data),
      .word_index(cand.word_index),
      .word_last(cand.word_last),
      .rank(cand.rank),
      .final_cand(cand.final_cand)
  );

endmodule
