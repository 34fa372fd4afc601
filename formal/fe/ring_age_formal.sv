module enm_fe_ring_age_formal
  import enm_fe_pkg::*;
(
    input logic [TimeW-1:0] newest,
    input logic [FillW-1:0] fill,
    input logic [TimeW-1:0] count,

    // unwrapped times whose low bits are the counts above
    input logic [2*TimeW-1:0] newest_true,
    input logic [2*TimeW-1:0] count_true
);

  localparam int unsigned TrueW = 2 * TimeW;
  localparam logic signed [TrueW-1:0] RangeMax = TrueW'(2 ** (TimeW - 1) - 1);
  localparam logic signed [TrueW-1:0] RangeMin = -TrueW'(2 ** (TimeW - 1));

  logic written;
  logic readable;
  logic stale;
  logic partner;

  enm_fe_resamp_age u_age (
      .newest(newest),
      .fill(fill),
      .count(count),
      .written(written),
      .readable(readable),
      .stale(stale),
      .partner(partner)
  );

  logic signed [TrueW-1:0] age;
  logic signed [TrueW-1:0] limit;
  logic in_range;

  assign age = $signed(newest_true - count_true);
  assign limit = TrueW'((fill < FillW'(RingSafe)) ? fill : FillW'(RingSafe));
  assign in_range = (newest_true[TimeW-1:0] == newest) && (count_true[TimeW-1:0] == count) &&
      (age >= RangeMin) && (age <= RangeMax) && (fill <= FillW'(RingSamples));

  always_comb begin
    if (in_range) begin
      f_age_written : assert (written == (age >= 0));
      f_age_readable : assert (readable == ((age >= 0) && (age < limit)));
      f_age_stale : assert (stale == (age >= limit));
      f_age_partner : assert (partner == ((age >= 1) && (age < limit)));
    end
  end

endmodule
