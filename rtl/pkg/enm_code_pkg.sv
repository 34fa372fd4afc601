// placeholder until the code design script writes this file
package enm_code_pkg;

  // increment of each pattern position q = 3 * (step mod 8) + output
  localparam logic [23:0][2:0] PunctInc = {
    3'd4, 3'd2, 3'd0,
    3'd3, 3'd1, 3'd0,
    3'd4, 3'd2, 3'd0,
    3'd3, 3'd0, 3'd0,
    3'd4, 3'd2, 3'd0,
    3'd3, 3'd1, 3'd0,
    3'd4, 3'd2, 3'd0,
    3'd3, 3'd0, 3'd0
  };

  localparam logic [4:0][4:0] IncPerPeriod = {5'd4, 5'd4, 5'd4, 5'd2, 5'd10};
  localparam logic [4:0][11:0] IncLen = {12'd527, 12'd527, 12'd527, 12'd263, 12'd1318};
  localparam logic [4:0][11:0] IlvStep = {12'd37, 12'd37, 12'd37, 12'd37, 12'd37};
  localparam logic [4:0][11:0] IlvStart = {12'd0, 12'd0, 12'd0, 12'd0, 12'd0};

endpackage
