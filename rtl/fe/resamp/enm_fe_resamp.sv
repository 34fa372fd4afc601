module enm_fe_resamp
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_fe_rec_if.sink rec,
    enm_fe_ring_rd_if.reader rd,
    enm_fe_ring_stat_if.reader stat,
    enm_fe_samp_if.source samp,
    enm_fe_ctrl_if.resamp ctrl
);

  localparam int unsigned Taps = enm_fe_tables_pkg::FarrowTaps;
  localparam int unsigned HalfTaps = Taps / 2;
  localparam int unsigned NeedW = $clog2(Taps + 1);
  localparam int unsigned PosLowW = StepFrac - FracW;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef enum logic [2:0] {
    StIdle  = 3'd0,
    StCheck = 3'd1,
    StRun   = 3'd2,
    StCut   = 3'd3,
    StDrain = 3'd4
  } state_e;

  if (Taps % 2 != 0) begin : g_shape_check
    $error("resampler needs an even tap count");
  end

  state_e state;
  record_t rec_q;
  logic rec_fire;

  // burst position
  logic [TimeW-1:0] win_next;
  logic [NeedW-1:0] need;
  logic [StepFrac-1:0] frac;
  logic [LengthW-1:0] issued;
  logic [LengthW-1:0] loaded;
  logic [LengthW-1:0] delivered;
  logic all_issued;

  // window
  logic [Taps-1:0][SampleW-1:0] window;
  logic win_readable;
  logic win_stale;
  logic shift;
  logic wants_sample;
  logic ring_cut;

  // fetch
  logic fetch_run;
  logic head_valid;
  logic [SampleW-1:0] head;
  logic fetch_busy;

  // interpolator
  logic flush;
  logic go;
  logic farrow_running;
  logic farrow_done;
  logic [SampleW-1:0] farrow_result;
  logic [StepFrac:0] frac_sum;

  // output queue and beat register
  logic [SampleW-1:0] out_fifo[OutDepth];
  logic out_rd_ptr;
  logic out_wr_ptr;
  logic [OutCountW-1:0] out_count;
  logic [OutCountW-1:0] in_flight;
  logic out_pop;

  logic samp_valid;
  logic samp_start;
  logic samp_last;
  logic samp_cut;
  logic [SampleW-1:0] samp_data;
  logic samp_free;
  logic samp_fire;
  logic load_start;
  logic load_cut;
  logic burst_done;
  logic drop;

  assign rec.ready  = rst_n && (state == StIdle) && ctrl.enable;
  assign rec_fire   = rec.valid && rec.ready;

  assign all_issued = issued == rec_q.length;
  assign samp_free  = !samp_valid || samp.ready;
  assign samp_fire  = samp_valid && samp.ready;
  assign burst_done = samp_fire && samp_last;

  // ring rule for the next sample of the window
  /* verilator lint_off PINCONNECTEMPTY */
  enm_fe_resamp_age u_win_age (
      .newest(stat.newest),
      .fill(stat.fill),
      .count(win_next),
      .written(),
      .readable(win_readable),
      .stale(win_stale),
      .partner()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // main state
  assign drop = (state == StCheck) && (!ctrl.enable || win_stale);
  assign load_start = (state == StCheck) && !drop;
  assign load_cut = (state == StCut) && samp_free && !(samp_fire && samp_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
    end else begin
      unique case (state)
        StIdle: begin
          if (rec_fire) begin
            state <= StCheck;
          end
        end
        StCheck: begin
          state <= drop ? StIdle : StRun;
        end
        StRun: begin
          if (burst_done) begin
            state <= StDrain;
          end else if (!ctrl.enable || ring_cut) begin
            state <= StCut;
          end
        end
        StCut: begin
          if (samp_free) begin
            state <= StDrain;
          end
        end
        StDrain: begin
          if (!samp_valid && !fetch_busy) begin
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rec_fire) begin
      rec_q <= rec.rec;
    end
  end

  // window fill and ring rule
  assign wants_sample = (state == StRun) && (need != '0) && !all_issued && !farrow_running;
  assign shift = wants_sample && head_valid && win_readable;
  assign ring_cut = wants_sample && win_stale;

  always_ff @(posedge clk) begin
    if (shift) begin
      window <= {head, window[Taps-1:1]};
    end
  end

  // position of the next output, P = start * 2^14 + j * step
  assign go = (state == StRun) && (need == '0) && !all_issued && !farrow_running &&
      (in_flight < OutCountW'(OutDepth)) && ctrl.enable;

  // The next fraction is summed in halves over two cycles. An output starts at least 10
  // cycles after a record is taken and 50 after the previous output, so the sum has settled.
  localparam int unsigned FracLowW = StepFrac / 2;
  localparam int unsigned FracHighW = StepFrac - FracLowW;

  logic [ FracLowW:0] frac_low_q;
  logic [FracHighW:0] frac_high_q;

  always_ff @(posedge clk) begin
    frac_low_q <= {1'b0, frac[FracLowW-1:0]} + {1'b0, rec_q.step[FracLowW-1:0]};
    frac_high_q <= {1'b0, frac[StepFrac-1:FracLowW]} + {1'b0, rec_q.step[StepFrac-1:FracLowW]} +
        (FracHighW + 1)'(frac_low_q[FracLowW]);
  end

  assign frac_sum = {frac_high_q, frac_low_q[FracLowW-1:0]};

  // The window count steps in halves. Its high half one ahead is registered, which is safe
  // because the high half changes at most every 2^16 samples and a record is taken two
  // cycles before the first shift.
  localparam int unsigned CountHalfW = TimeW / 2;

  logic [CountHalfW-1:0] win_high_one_q;

  always_ff @(posedge clk) begin
    win_high_one_q <= win_next[TimeW-1:CountHalfW] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rec_fire) begin
      win_next <= rec.rec.start[PosW-1:FracW] - TimeW'(HalfTaps - 1);
      frac <= {rec.rec.start[FracW-1:0], PosLowW'(0)};
    end else begin
      if (shift) begin
        win_next <= {
          (&win_next[CountHalfW-1:0]) ? win_high_one_q : win_next[TimeW-1:CountHalfW],
          win_next[CountHalfW-1:0] + 1'b1
        };
      end
      if (go) begin
        frac <= frac_sum[StepFrac-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need   <= '0;
      issued <= '0;
    end else if (rec_fire) begin
      need   <= NeedW'(Taps);
      issued <= '0;
    end else begin
      if (go) begin
        need   <= NeedW'(rec_q.step[StepW-1:StepFrac]) + NeedW'(frac_sum[StepFrac]);
        issued <= issued + 1'b1;
      end else if (shift) begin
        need <= need - 1'b1;
      end
    end
  end

  // ring reads
  assign fetch_run = (state == StRun) && !all_issued;

  enm_fe_resamp_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .load(rec_fire),
      .first(rec.rec.start[PosW-1:FracW] - TimeW'(HalfTaps - 1)),
      .run(fetch_run),
      .pop(shift),
      .head_valid(head_valid),
      .head(head),
      .busy(fetch_busy),
      .rd(rd),
      .stat(stat)
  );

  // interpolation
  assign flush = (state != StRun);

  enm_fe_resamp_farrow u_farrow (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(go),
      .mu(frac[StepFrac-1-:FracW]),
      .window(window),
      .running(farrow_running),
      .done(farrow_done),
      .result(farrow_result)
  );

  // results wait for the beat register, and go keeps them within the depth
  assign out_pop = (state == StRun) && samp_free && (out_count != '0);

  always_ff @(posedge clk) begin
    if (farrow_done) begin
      out_fifo[out_wr_ptr] <= farrow_result;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_rd_ptr <= 1'b0;
      out_wr_ptr <= 1'b0;
      out_count  <= '0;
      in_flight  <= '0;
    end else begin
      if (farrow_done) begin
        out_wr_ptr <= !out_wr_ptr;
      end
      if (out_pop) begin
        out_rd_ptr <= !out_rd_ptr;
      end
      out_count <= out_count + OutCountW'(farrow_done) - OutCountW'(out_pop);
      in_flight <= in_flight + OutCountW'(go) - OutCountW'(out_pop);
    end
  end

  // beat register toward the output unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samp_valid <= 1'b0;
    end else if (load_start || out_pop || load_cut) begin
      samp_valid <= 1'b1;
    end else if (samp_fire) begin
      samp_valid <= 1'b0;
    end
  end

  // The fields load in every check cycle, also one that drops the record, so the ring test
  // stays off their enables. No beat is pending in StCheck, and samp_valid keeps a drop unseen.
  always_ff @(posedge clk) begin
    if ((state == StCheck) || out_pop || load_cut) begin
      samp_start <= (state == StCheck);
      samp_cut   <= load_cut;
      samp_last  <= out_pop && (loaded == rec_q.length - 1'b1);
      samp_data  <= out_fifo[out_rd_ptr];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || rec_fire) begin
      loaded <= '0;
      delivered <= '0;
    end else begin
      if (out_pop) begin
        loaded <= loaded + 1'b1;
      end
      if (samp_fire && !samp_start && !samp_cut) begin
        delivered <= delivered + 1'b1;
      end
    end
  end

  assign samp.valid = samp_valid;
  assign samp.start = samp_start;
  assign samp.last = samp_last;
  assign samp.cut = samp_cut;
  assign samp.rec = rec_q;
  assign samp.sample_i = samp_data[IqW-1:0];
  assign samp.sample_q = samp_data[SampleW-1:IqW];
  assign samp.delivered = delivered;

  // status and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.ev_cut_burst <= 1'b0;
    end else begin
      ctrl.ev_cut_burst <= drop || load_cut;
    end
  end

  assign ctrl.burst_busy = state != StIdle;

endmodule
