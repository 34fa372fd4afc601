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

  assign age = newest - count;
  assign limit = (fill < FillW'(RingSafe)) ? fill : FillW'(RingSafe);

  assign written = !age[TimeW-1];
  assign readable = (age[TimeW-1:FillW] == '0) && (age[FillW-1:0] < limit);
  assign stale = written && !readable;

  // the next count is written too
  assign partner = written && (age != '0);

endmodule
