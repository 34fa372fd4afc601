module enm_fe_ring_hist_formal
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic rst_free,
    input logic enable,
    input logic [NumClasses-1:0] class_used,
    input logic [NumClasses-1:0][BoundW-1:0] class_low,
    input logic [NumClasses-1:0][BoundW-1:0] class_high,
    input logic [BoundW-1:0] age_span,
    input logic pair_start,
    input entry_t new_entry,
    input logic age_start,
    input logic [TimeW-1:0] age_base,

    // unwrapped times whose low bits are the two counts compared
    input logic [2*TimeW-1:0] later_true,
    input logic [2*TimeW-1:0] earlier_true
);

  localparam int unsigned TrueW = 2 * TimeW;
  localparam logic signed [TrueW-1:0] RangeMax = TrueW'(2 ** (TimeW - 1) - 1);
  localparam logic signed [TrueW-1:0] RangeMin = -TrueW'(2 ** (TimeW - 1));

  // history states, as encoded in the unit
  localparam logic [2:0] StateDistance = 3'd1;
  localparam logic [2:0] StateFit = 3'd2;
  localparam logic [2:0] StateAgeDiff = 3'd4;
  localparam logic [2:0] StateAgeCheck = 3'd5;

  // reset in the first cycle, and at any time after
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q && rst_free;

  logic pair_done;
  logic pair_found;
  logic [ClassW-1:0] pair_class;
  entry_t pair_entry;
  logic age_done;
  logic ev_unpaired;
  logic [HistCountW-1:0] count;

  enm_fe_sync_hist u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .class_used(class_used),
      .class_low(class_low),
      .class_high(class_high),
      .age_span(age_span),
      .pair_start(pair_start),
      .new_entry(new_entry),
      .pair_done(pair_done),
      .pair_found(pair_found),
      .pair_class(pair_class),
      .pair_entry(pair_entry),
      .age_start(age_start),
      .age_base(age_base),
      .age_done(age_done),
      .ev_unpaired(ev_unpaired),
      .count(count)
  );

  // the two times compared, taken in the cycle the difference is formed
  logic [TimeW-1:0] later_q;
  logic [TimeW-1:0] earlier_q;

  always_ff @(posedge clk) begin
    if (u_hist.state == StateDistance) begin
      later_q <= new_entry.count;
      earlier_q <= u_hist.entries[u_hist.index].count;
    end else if (u_hist.state == StateAgeDiff) begin
      later_q <= age_base;
      earlier_q <= u_hist.entries[0].count;
    end
  end

  logic signed [TrueW-1:0] distance;
  logic in_range;

  assign distance = $signed(later_true - earlier_true);
  assign in_range = (later_true[TimeW-1:0] == later_q) && (earlier_true[TimeW-1:0] == earlier_q) &&
      (distance >= RangeMin) && (distance <= RangeMax);

  // pairing: a class fits when its bounds hold the true spacing
  for (genvar c = 0; c < NumClasses; c++) begin : g_classes
    always_comb begin
      if (rst_n && enable && (u_hist.state == StateFit) && in_range) begin
        f_pair_fit :
        assert (u_hist.fits[c] == (class_used[c] && (distance >= $signed(TrueW'(class_low[c]))) &&
            (distance <= $signed(TrueW'(class_high[c])))));
      end
    end
  end

  // ageing: the oldest entry leaves when the true age exceeds the span
  always_comb begin
    if (rst_n && enable && (u_hist.state == StateAgeCheck) && in_range) begin
      f_age_out :
      assert (u_hist.aged == ((count != '0) && (distance > $signed(TrueW'(age_span)))));
    end
  end

endmodule
