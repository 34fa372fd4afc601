module enm_fe_sync_track
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_fe_metric_if.sink metric,
    input logic enable,
    input logic [SpanW-1:0] cluster_span,
    input logic sample_release,
    input logic cands_clear,
    output logic sample_done,
    output logic sample_first,
    output logic sample_complete,
    output logic [TimeW-1:0] age_base,
    output logic has_arrival,
    output logic [CandCountW-1:0] cand_count,
    output cand_t [NumCands-1:0] cands
);

  typedef enum logic [1:0] {
    TrackIdle    = 2'd0,
    TrackCompare = 2'd1,
    TrackUpdate  = 2'd2,
    TrackWait    = 2'd3
  } track_state_e;

  track_state_e state;
  logic take;

  // sample n
  logic [TimeW-1:0] cur_count;
  logic [TimeW-1:0] cur_next;
  logic [CorrW-1:0] cur_corr_i;
  logic [CorrW-1:0] cur_corr_q;
  logic [MetricW-1:0] cur_metric;
  logic [EnergyW-1:0] cur_energy;
  logic cur_above;
  logic cur_first;

  // samples n - 1 and n - 2
  logic [TimeW-1:0] prev_count;
  logic [CorrW-1:0] prev_corr_i;
  logic [CorrW-1:0] prev_corr_q;
  logic [MetricW-1:0] prev_metric;
  logic [EnergyW-1:0] prev_energy;
  logic prev_above;
  logic prev_rising;
  logic [CorrW-1:0] older_corr_i;
  logic [CorrW-1:0] older_corr_q;
  logic first_pending;

  logic rising;
  logic stronger;
  logic strong_valid;

  // open cluster
  logic cluster_open;
  logic [TimeW-1:0] cluster_start;
  logic [SpanW-1:0] span_left;

  logic arrival;
  logic at_end;
  logic complete;
  logic opens;
  cand_t arrival_cand;

  assign metric.ready = rst_n && (!enable || (state == TrackIdle));
  assign take = metric.valid && metric.ready && enable;

  // sample n - 1 is an arrival once M(n) is known
  assign arrival = prev_above && prev_rising && !rising;
  assign at_end = cluster_open && (span_left == '0);
  assign complete = at_end && !rising;
  assign opens = (complete || !cluster_open) && cur_above;

  always_comb begin
    arrival_cand.count  = prev_count;
    arrival_cand.metric = prev_metric;
    arrival_cand.energy = prev_energy;
    arrival_cand.corr_i = {cur_corr_i, prev_corr_i, older_corr_i};
    arrival_cand.corr_q = {cur_corr_q, prev_corr_q, older_corr_q};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state <= TrackIdle;
    end else begin
      unique case (state)
        TrackIdle: begin
          if (take) begin
            state <= TrackCompare;
          end
        end
        TrackCompare: state <= TrackUpdate;
        TrackUpdate: state <= TrackWait;
        TrackWait: begin
          if (sample_release) begin
            state <= TrackIdle;
          end
        end
        default: state <= TrackIdle;
      endcase
    end
  end

  // sample capture
  always_ff @(posedge clk) begin
    if (take) begin
      cur_count  <= metric.count;
      cur_corr_i <= metric.corr_i;
      cur_corr_q <= metric.corr_q;
      cur_metric <= metric.metric;
      cur_energy <= metric.energy;
      cur_above  <= metric.above;
    end
  end

  // the next count steps in halves, the high half one ahead taken with the sample
  localparam int unsigned CountHalfW = TimeW / 2;

  logic [CountHalfW-1:0] cur_high_one;

  always_ff @(posedge clk) begin
    if (take) begin
      cur_high_one <= metric.count[TimeW-1:CountHalfW] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == TrackCompare) begin
      cur_next <= {
        (&cur_count[CountHalfW-1:0]) ? cur_high_one : cur_count[TimeW-1:CountHalfW],
        cur_count[CountHalfW-1:0] + 1'b1
      };
      rising <= cur_metric > prev_metric;
      stronger <= !strong_valid || (prev_metric > cands[StrongSlot].metric);
    end
  end

  // the samples before the first one of a detection count as zero
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      prev_corr_i   <= '0;
      prev_corr_q   <= '0;
      prev_metric   <= '0;
      prev_energy   <= '0;
      prev_above    <= 1'b0;
      prev_rising   <= 1'b0;
      older_corr_i  <= '0;
      older_corr_q  <= '0;
      first_pending <= 1'b1;
      cur_first     <= 1'b0;
    end else if (take) begin
      first_pending <= 1'b0;
      cur_first     <= first_pending;
    end else if (state == TrackUpdate) begin
      prev_count   <= cur_count;
      prev_corr_i  <= cur_corr_i;
      prev_corr_q  <= cur_corr_q;
      prev_metric  <= cur_metric;
      prev_energy  <= cur_energy;
      prev_above   <= cur_above;
      prev_rising  <= rising;
      older_corr_i <= prev_corr_i;
      older_corr_q <= prev_corr_q;
    end
  end

  // cluster window
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      cluster_open <= 1'b0;
    end else if (state == TrackUpdate) begin
      if (opens) begin
        cluster_open  <= 1'b1;
        cluster_start <= cur_count;
        span_left     <= cluster_span - 1'b1;
      end else if (complete) begin
        cluster_open <= 1'b0;
      end else if (cluster_open && !at_end) begin
        span_left <= span_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == TrackUpdate) begin
      if (opens) begin
        age_base <= cur_count;
      end else if (cluster_open && !complete) begin
        age_base <= cluster_start;
      end else begin
        age_base <= cur_next;
      end
    end
  end

  // candidate store
  always_ff @(posedge clk) begin
    if (!rst_n || !enable || cands_clear) begin
      cand_count   <= '0;
      strong_valid <= 1'b0;
    end else if ((state == TrackUpdate) && arrival) begin
      if (cand_count != CandCountW'(FirstArrivals)) begin
        cand_count <= cand_count + 1'b1;
      end
      if (stronger) begin
        strong_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state == TrackUpdate) && arrival) begin
      if (cand_count != CandCountW'(FirstArrivals)) begin
        cands[cand_count[CandIndexW-2:0]] <= arrival_cand;
      end
      if (stronger) begin
        cands[StrongSlot] <= arrival_cand;
      end
    end
  end

  // handed to the sequencer one cycle after the update
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      sample_done <= 1'b0;
    end else begin
      sample_done <= state == TrackUpdate;
    end
  end

  always_ff @(posedge clk) begin
    if (state == TrackUpdate) begin
      sample_first    <= cur_first;
      sample_complete <= complete;
    end
  end

  assign has_arrival = strong_valid;

endmodule
