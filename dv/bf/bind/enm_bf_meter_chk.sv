module enm_bf_meter_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic enable_rise,
    input logic ev_commit_done,
    input logic [MeterKW-1:0] meter_k,
    input logic [4:0] meter_sel,
    input logic [MeterResultW-1:0] meter_value,
    input logic [MeterSeqW-1:0] meter_seq,
    input logic ev_meter_ready,
    input logic line_valid,
    input logic beam_valid,
    input logic [BeamW-1:0] beam_index
);

  localparam int unsigned SinceW = 11;
  localparam int unsigned WindowCountW = MeterKMax + 1;
  localparam int unsigned NextTakeOffset = MeterLatchOffset + 2;

  // cycles since the latest take, saturating
  logic started;
  logic [SinceW-1:0] since;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      since   <= '0;
    end else if (take) begin
      started <= 1'b1;
      since   <= SinceW'(1);
    end else if (since != '1) begin
      since <= since + 1'b1;
    end
  end

  // own window reading
  logic open;
  logic restart;
  logic last;
  logic [MeterKW-1:0] window_k;
  logic [WindowCountW-1:0] count;
  logic new_window;
  logic latch_due;

  assign new_window = take && (!open || restart);
  assign latch_due  = last && (since == SinceW'(MeterLatchOffset));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      restart <= 1'b0;
      last <= 1'b0;
      count <= '0;
    end else begin
      restart <= ev_commit_done || enable_rise || (restart && !take);
      if (new_window) begin
        open <= 1'b1;
        window_k <= meter_k;
        count <= WindowCountW'(1);
        last <= 1'b0;
      end else if (take) begin
        count <= count + 1'b1;
        last  <= count + 1'b1 == WindowCountW'(1) << window_k;
      end else if (latch_due) begin
        open <= 1'b0;
        last <= 1'b0;
      end
    end
  end

  // the unit's inputs keep the pass schedule
  a_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !started || since >= SinceW'(NextTakeOffset));

  a_write_outside_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid |-> !take && (!started || since >= SinceW'(PassCycles)));

  a_beam_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      beam_valid |-> started && since == SinceW'(FifoWriteOffset) +
      SinceW'(beam_index) * SinceW'(BeamSpacing));

  a_window_k :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_window |-> meter_k >= MeterKW'(MeterKMin) && meter_k <= MeterKW'(MeterKMax));

  // window and latch
  a_count_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> count != '0 && count <= WindowCountW'(1) << window_k);

  a_no_take_before_latch :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !last);

  a_latch_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ev_meter_ready == latch_due);

  // sequence
  a_seq_reset :
  assert property (@(posedge clk) !rst_n |=> meter_seq == '0);

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) ev_meter_ready |=> meter_seq == $past(
      meter_seq
  ) + 1'b1);

  a_seq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ev_meter_ready |=> $stable(meter_seq));

  a_value_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      meter_sel >= 5'(Channels + Beams) |-> meter_value == '0);

endmodule

bind enm_bf_meter enm_bf_meter_chk u_meter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(pass.take),
    .enable_rise(ctrl.enable_rise),
    .ev_commit_done(ctrl.ev_commit_done),
    .meter_k(ctrl.meter_k),
    .meter_sel(ctrl.meter_sel),
    .meter_value(ctrl.meter_value),
    .meter_seq(ctrl.meter_seq),
    .ev_meter_ready(ctrl.ev_meter_ready),
    .line_valid(line_wr.valid),
    .beam_valid(beam.valid),
    .beam_index(beam.beam)
);
