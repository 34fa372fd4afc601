module enm_fe_sync_hist_chk
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [2:0] state,
    input logic [$clog2(HistDepth)-1:0] index,
    input logic [HistCountW-1:0] count,
    input logic [HistDepth-1:0][TimeW-1:0] entry_count,
    input logic shift_out,
    input logic full,
    input logic pair_start,
    input logic [TimeW-1:0] new_count,
    input logic age_start,
    input logic [TimeW-1:0] age_base,
    input logic [NumClasses-1:0] class_used,
    input logic [NumClasses-1:0][BoundW-1:0] class_low,
    input logic [NumClasses-1:0][BoundW-1:0] class_high,
    input logic [BoundW-1:0] age_span,
    input logic [NumClasses-1:0] fits,
    input logic aged
);

  localparam int unsigned TrueW = 2 * TimeW;
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateDistance = 3'd1;
  localparam logic [2:0] StateStore = 3'd3;
  localparam logic [2:0] StateAgeDiff = 3'd4;

  // Unwrapped sample time. Every time the history sees is within a cluster span of the
  // last one, so a signed step of 32 bits unwraps it.
  logic [TrueW-1:0] now_true;
  logic now_valid;
  logic [TrueW-1:0] new_true;
  logic [TrueW-1:0] base_true;

  function automatic logic [TrueW-1:0] unwrap(input logic [TimeW-1:0] time_value);
    if (!now_valid) begin
      return TrueW'(time_value);
    end
    return now_true + TrueW'($signed(time_value - now_true[TimeW-1:0]));
  endfunction

  always_comb begin
    new_true  = unwrap(new_count);
    base_true = unwrap(age_base);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      now_valid <= 1'b0;
    end else if (state == StateIdle) begin
      if (pair_start) begin
        now_true  <= new_true;
        now_valid <= 1'b1;
      end else if (age_start) begin
        now_true  <= base_true;
        now_valid <= 1'b1;
      end
    end
  end

  // unwrapped times of the entries, moved as the history moves its entries
  logic [TrueW-1:0] entry_true[HistDepth];

  always_ff @(posedge clk) begin
    if (shift_out) begin
      for (int e = 0; e < HistDepth - 1; e++) begin
        entry_true[e] <= entry_true[e+1];
      end
    end
    if (state == StateStore) begin
      if (full) begin
        entry_true[HistDepth-1] <= new_true;
      end else begin
        entry_true[count[$clog2(HistDepth)-1:0]] <= new_true;
      end
    end
  end

  for (genvar e = 0; e < HistDepth; e++) begin : g_entries
    a_entry_time :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
        count > HistCountW'(e) |-> entry_true[e][TimeW-1:0] == entry_count[e]);
  end

  // true differences of the two compares
  logic signed [TrueW-1:0] pair_true;
  logic signed [TrueW-1:0] age_true;

  assign pair_true = $signed(new_true - entry_true[index]);
  assign age_true  = $signed(base_true - entry_true[0]);

  function automatic logic [NumClasses-1:0] fits_of(
      input logic signed [TrueW-1:0] distance, input logic [NumClasses-1:0] used,
      input logic [NumClasses-1:0][BoundW-1:0] low, input logic [NumClasses-1:0][BoundW-1:0] high);
    for (int c = 0; c < NumClasses; c++) begin
      fits_of[c] = used[c] && (distance >= $signed(TrueW'(low[c]))) &&
          (distance <= $signed(TrueW'(high[c])));
    end
  endfunction

  // the pairing and ageing compares give the answer of the true, unwrapped difference
  a_pair_fit :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      state == StateDistance |=>
      fits == fits_of($past(pair_true), class_used, class_low, class_high));

  a_age_out :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      state == StateAgeDiff |=>
      aged == (count != '0 && $past(age_true) > $signed(TrueW'(age_span))));

  c_pair_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !enable)
      state == StateDistance && new_count < entry_count[index]);

endmodule

bind enm_fe_sync_hist enm_fe_sync_hist_chk u_hist_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .state(state),
    .index(index),
    .count(count),
    .entry_count({
      entries[7].count,
      entries[6].count,
      entries[5].count,
      entries[4].count,
      entries[3].count,
      entries[2].count,
      entries[1].count,
      entries[0].count
    }),
    .shift_out(shift_out),
    .full(full),
    .pair_start(pair_start),
    .new_count(new_entry.count),
    .age_start(age_start),
    .age_base(age_base),
    .class_used(class_used),
    .class_low(class_low),
    .class_high(class_high),
    .age_span(age_span),
    .fits(fits),
    .aged(aged)
);
