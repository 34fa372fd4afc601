module enm_fe_resamp_age
  import enm_fe_pkg::*;
(
    input logic [TimeW-1:0] newest,
    input logic [FillW-1:0] fill,
    input logic [TimeW-1:0] count,
    output logic written,
    output logic readable,
    output logic stale,
    output logic partner
);

  logic [TimeW-1:0] age;
  logic [FillW-1:0] limit;

  assign age   = newest - count;
  assign limit = (fill < FillW'(RingSafe)) ? fill : FillW'(RingSafe);

  // age < limit splits into a subtraction of the low bits and an equality of the high
  // bits, which keeps the full subtraction off the readable test
  logic [FillW:0] low_diff;
  logic [TimeW-FillW-1:0] count_high_next;
  logic high_match;

  assign low_diff = {1'b0, newest[FillW-1:0]} - {1'b0, count[FillW-1:0]};
  assign count_high_next = count[TimeW-1:FillW] + 1'b1;
  assign high_match = low_diff[FillW] ? (newest[TimeW-1:FillW] == count_high_next) :
      (newest[TimeW-1:FillW] == count[TimeW-1:FillW]);

  assign written = !age[TimeW-1];
  assign readable = high_match && (low_diff[FillW-1:0] < limit);
  assign stale = written && !readable;

  // The next count is written too. This is read only beside readable, where the age is the
  // low difference, so the full subtraction stays off the test.
  assign partner = readable && (low_diff[FillW-1:0] != '0);

endmodule
