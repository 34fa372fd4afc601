module enm_fe_corr
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_fe_ring_stat_if.corr stat,
    enm_fe_ring_rd_if.reader rd,
    enm_fe_metric_if.source metric,
    enm_fe_ctrl_if.corr ctrl
);

  localparam int unsigned AccW = RepW + IqW + 1 + RepAddrW;
  localparam int unsigned WordsW = $clog2(RepLenMax / 2 + 2);
  localparam int unsigned IndexW = RepAddrW + 2;
  localparam int unsigned SampleAddrW = RingAddrW + 1;

  typedef enum logic [2:0] {
    CorrIdle = 3'd0,
    CorrMeasure = 3'd1,
    CorrWait = 3'd2,
    CorrStart = 3'd3,
    CorrLoad = 3'd4,
    CorrRun = 3'd5,
    CorrMetric = 3'd6
  } state_e;

  state_e state_q;
  logic active_q;
  logic [RepLenW-1:0] length_q;
  logic [RepEnergyW-1:0] rep_energy_q;
  logic [ThreshW-1:0] threshold_q;

  // pending sample
  logic processable;
  logic pending_q;
  logic [TimeW-1:0] pending_count_q;
  logic take_pending;

  assign processable = stat.written && ctrl.enable && active_q && (FillW'(length_q) <= stat.fill);
  assign take_pending = (state_q == CorrWait) && pending_q;
  assign stat.corr_ready = !(pending_q && ctrl.enable) && !processable;
  assign ctrl.active = active_q && ctrl.enable;

  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl.enable) begin
      pending_q <= 1'b0;
    end else if (processable) begin
      pending_q <= 1'b1;
    end else if (take_pending) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (processable) begin
      pending_count_q <= stat.newest;
    end
  end

  // window of the sample in work
  logic [TimeW-1:0] window_count_q;
  logic [SampleAddrW-1:0] first_q;
  logic [RingAddrW-1:0] word_q;
  logic [WordsW-1:0] words_left_q;
  logic [RepLenW-1:0] measure_left_q;

  logic mac_clear;
  logic mac_done;
  logic signed [AccW-1:0] acc_i;
  logic signed [AccW-1:0] acc_q;
  logic [EnergyW-1:0] acc_e;

  logic metric_start;
  logic metric_done;
  logic result_ready_q;
  logic out_valid_q;
  logic out_load;

  assign rd.req = ctrl.enable && (state_q == CorrRun) && (words_left_q != '0);
  assign rd.addr = word_q;
  assign mac_clear = (state_q == CorrIdle) || (state_q == CorrLoad);
  assign metric_start = (state_q == CorrRun) && mac_done;
  assign out_load = (state_q == CorrMetric) && result_ready_q && (!out_valid_q || metric.ready);

  // control
  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl.enable) begin
      state_q  <= CorrIdle;
      active_q <= 1'b0;
    end else begin
      case (state_q)
        CorrIdle: begin
          state_q <= CorrMeasure;
        end
        CorrMeasure: begin
          if (mac_done) begin
            state_q  <= CorrWait;
            active_q <= 1'b1;
          end
        end
        CorrWait: begin
          if (pending_q) begin
            state_q <= CorrStart;
          end
        end
        CorrStart: begin
          state_q <= CorrLoad;
        end
        CorrLoad: begin
          state_q <= CorrRun;
        end
        CorrRun: begin
          if (mac_done) begin
            state_q <= CorrMetric;
          end
        end
        CorrMetric: begin
          if (out_load) begin
            state_q <= CorrWait;
          end
        end
        default: begin
          state_q <= CorrIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      CorrIdle: begin
        length_q <= ctrl.replica_len;
        measure_left_q <= ctrl.replica_len;
      end
      CorrMeasure: begin
        if (measure_left_q != '0) begin
          measure_left_q <= measure_left_q - 1'b1;
        end
        if (mac_done) begin
          rep_energy_q <= acc_e[RepEnergyW-1:0];
        end
      end
      CorrWait: begin
        window_count_q <= pending_count_q;
        threshold_q <= ctrl.threshold;
      end
      CorrStart: begin
        first_q <= window_count_q[SampleAddrW-1:0] - SampleAddrW'(length_q - 1'b1);
      end
      CorrLoad: begin
        word_q <= first_q[SampleAddrW-1:1];
        words_left_q <= WordsW'(window_count_q[SampleAddrW-1:1] - first_q[SampleAddrW-1:1] + 1'b1);
      end
      CorrRun: begin
        if (rd.gnt) begin
          word_q <= word_q + 1'b1;
          words_left_q <= words_left_q - 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // sample slots, two per granted word or one a cycle while measuring
  logic low_q;
  logic high_q;
  logic last_low_q;
  logic last_high_q;
  logic signed [IndexW-1:0] index_q;
  logic measure_slot;
  logic slot_valid;
  logic slot_last;
  logic slot_use;

  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl.enable) begin
      low_q  <= 1'b0;
      high_q <= 1'b0;
    end else begin
      low_q  <= rd.gnt && (state_q == CorrRun);
      high_q <= low_q;
    end
  end

  always_ff @(posedge clk) begin
    last_low_q  <= words_left_q == WordsW'(1);
    last_high_q <= last_low_q;
  end

  assign measure_slot = (state_q == CorrMeasure) && (measure_left_q != '0);
  assign slot_valid = measure_slot || low_q || high_q;
  assign slot_last = measure_slot ? (measure_left_q == RepLenW'(1)) : (high_q && last_high_q);
  assign slot_use = slot_valid && !index_q[IndexW-1] && (IndexW'(length_q) > index_q);

  always_ff @(posedge clk) begin
    if (state_q == CorrIdle) begin
      index_q <= '0;
    end else if (state_q == CorrLoad) begin
      index_q <= -IndexW'(first_q[0]);
    end else if (slot_valid) begin
      index_q <= index_q + 1'b1;
    end
  end

  // replica ram, loaded only while disabled
  logic rep_en;
  logic rep_we;
  logic [RepAddrW-1:0] rep_addr;
  logic [RepWordW-1:0] rep_rdata;

  assign rep_we   = !ctrl.enable && ctrl.rep_we;
  assign rep_en   = rep_we || (ctrl.enable && slot_use);
  assign rep_addr = ctrl.enable ? index_q[RepAddrW-1:0] : ctrl.rep_addr;

  enm_ram_sp #(
      .Words(RepDepth),
      .Width(RepWordW)
  ) u_replica (
      .clk(clk),
      .en(rep_en),
      .we(rep_we),
      .addr(rep_addr),
      .wdata(ctrl.rep_data),
      .rdata(rep_rdata)
  );

  // align slots with the replica data
  logic [1:0] use_q;
  logic [1:0] last_q;
  logic [1:0] high_slot_q;
  logic [SampleW-1:0] word_high_q;
  logic measuring;
  logic [SampleW-1:0] sample;
  logic signed [RepW-1:0] rep_i;
  logic signed [RepW-1:0] rep_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl.enable) begin
      use_q  <= '0;
      last_q <= '0;
    end else begin
      use_q  <= {use_q[0], slot_use};
      last_q <= {last_q[0], slot_last};
    end
  end

  always_ff @(posedge clk) begin
    high_slot_q <= {high_slot_q[0], high_q};
    if (rd.rvalid) begin
      word_high_q <= rd.rdata[RingWordW-1:SampleW];
    end
  end

  assign measuring = state_q == CorrMeasure;
  assign rep_i = rep_rdata[RepW-1:0];
  assign rep_q = rep_rdata[RepWordW-1:RepW];

  always_comb begin
    if (measuring) begin
      sample = {IqW'(rep_q), IqW'(rep_i)};
    end else if (high_slot_q[1]) begin
      sample = word_high_q;
    end else begin
      sample = rd.rdata[SampleW-1:0];
    end
  end

  enm_fe_corr_mac #(
      .AccW(AccW)
  ) u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .flush(!ctrl.enable),
      .clear(mac_clear),
      .in_valid(use_q[1]),
      .in_last(last_q[1]),
      .x_i(sample[IqW-1:0]),
      .x_q(sample[SampleW-1:IqW]),
      .r_i(measuring ? '0 : rep_i),
      .r_q(measuring ? '0 : rep_q),
      .acc_i(acc_i),
      .acc_q(acc_q),
      .acc_e(acc_e),
      .done(mac_done)
  );

  // metric and threshold
  logic signed [CorrW-1:0] result_i;
  logic signed [CorrW-1:0] result_q;
  logic [MetricW-1:0] result_metric;
  logic [EnergyW-1:0] result_energy;
  logic result_above;

  enm_fe_corr_metric #(
      .AccW(AccW)
  ) u_metric (
      .clk(clk),
      .rst_n(rst_n),
      .abort(!ctrl.enable),
      .start(metric_start),
      .acc_i(acc_i),
      .acc_q(acc_q),
      .acc_e(acc_e),
      .rep_energy(rep_energy_q),
      .threshold(threshold_q),
      .done(metric_done),
      .corr_i(result_i),
      .corr_q(result_q),
      .metric(result_metric),
      .energy(result_energy),
      .above(result_above)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl.enable) begin
      result_ready_q <= 1'b0;
    end else if (metric_done) begin
      result_ready_q <= 1'b1;
    end else if (out_load) begin
      result_ready_q <= 1'b0;
    end
  end

  // result register
  // A result not yet taken is dropped, and valid falls in the cycle ENABLE clears, because the
  // sync unit drops its own state in that cycle too.
  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl.enable) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (metric.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      metric.count  <= window_count_q;
      metric.corr_i <= result_i;
      metric.corr_q <= result_q;
      metric.metric <= result_metric;
      metric.energy <= result_energy;
      metric.above  <= result_above;
    end
  end

  assign metric.valid = out_valid_q && ctrl.enable;

endmodule
