module tb_cordic;
  import enm_fe_pkg::*;

  localparam int unsigned DataW = 18;
  localparam int unsigned WideW = DataW + 2;
  localparam int unsigned Vectors = 3000;
  localparam int unsigned Watchdog = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic rotate_start;
  logic vector_start;
  logic divide_start;
  logic signed [DataW-1:0] x_in;
  logic signed [DataW-1:0] y_in;
  logic [PhaseW-1:0] angle;
  logic [DividerNumW-1:0] numer;
  logic [DividerDenW-1:0] denom;
  logic rotate_busy;
  logic rotate_done;
  logic vector_busy;
  logic vector_done;
  logic divide_busy;
  logic divide_done;
  logic signed [WideW-1:0] rotate_x;
  logic signed [WideW-1:0] rotate_y;
  logic signed [WideW-1:0] vector_x;
  logic signed [WideW-1:0] vector_y;
  logic [DividerNumW-1:0] quotient;

  enm_fe_cordic #(
      .DataW(DataW),
      .Vectoring(1'b0)
  ) u_rotate (
      .clk  (clk),
      .rst_n(rst_n),
      .start(rotate_start),
      .x_in (x_in),
      .y_in (y_in),
      .angle(angle),
      .busy (rotate_busy),
      .done (rotate_done),
      .x_out(rotate_x),
      .y_out(rotate_y)
  );

  enm_fe_cordic #(
      .DataW(DataW),
      .Vectoring(1'b1)
  ) u_vector (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vector_start),
      .x_in (x_in),
      .y_in (y_in),
      .angle(angle),
      .busy (vector_busy),
      .done (vector_done),
      .x_out(vector_x),
      .y_out(vector_y)
  );

  enm_fe_divider u_divide (
      .clk(clk),
      .rst_n(rst_n),
      .start(divide_start),
      .numer(numer),
      .denom(denom),
      .busy(divide_busy),
      .done(divide_done),
      .quotient(quotient)
  );

  // reference, written from the arithmetic rules of the specification
  function automatic void cordic_ref(input bit vectoring, input logic signed [DataW-1:0] x0,
                                     input logic signed [DataW-1:0] y0, input logic [31:0] z0,
                                     output logic signed [WideW-1:0] x_ref,
                                     output logic signed [WideW-1:0] y_ref);
    logic signed [WideW-1:0] x;
    logic signed [WideW-1:0] y;
    logic signed [WideW-1:0] x_next;
    logic [31:0] z;
    x = WideW'(x0);
    y = WideW'(y0);
    z = z0;
    if (vectoring ? x < 0 : z[31:30] == 2'b01 || z[31:30] == 2'b10) begin
      x = -x;
      y = -y;
      z = z - 32'h8000_0000;
    end
    for (int i = 0; i < CordicIters; i++) begin
      x_next = x;
      if (vectoring ? y < 0 : !z[31]) begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - enm_fe_tables_pkg::CordicAtan[i];
      end else begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + enm_fe_tables_pkg::CordicAtan[i];
      end
      x = x_next;
    end
    x_ref = x;
    y_ref = y;
  endfunction

  function automatic logic [DividerNumW-1:0] divide_ref(input logic [DividerNumW-1:0] n,
                                                        input logic [DividerDenW-1:0] d);
    return (d == '0) ? '1 : n / DividerNumW'(d);
  endfunction

  // operands with a share of edge values
  function automatic logic [DataW-1:0] pick_data();
    case ($urandom_range(
        9
    ))
      0: return {1'b1, {(DataW - 1) {1'b0}}};
      1: return {1'b0, {(DataW - 1) {1'b1}}};
      2: return DataW'($urandom_range(2)) - 1'b1;
      default: return DataW'($urandom);
    endcase
  endfunction

  function automatic logic [31:0] pick_angle();
    case ($urandom_range(
        9
    ))
      0: return {2'($urandom_range(3)), 30'h0};
      1: return {2'($urandom_range(3)), 30'h0} - 1'b1;
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [63:0] pick_width(input int unsigned width);
    logic [63:0] value;
    value = {$urandom, $urandom};
    return (width == 0) ? '0 : value >> (64 - width);
  endfunction

  int errors = 0;

  task automatic expect_done(ref logic done, input int unsigned latency, input string name);
    int unsigned cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!done && cycles < Watchdog);
    if (cycles != latency) begin
      $error("%s done %0d cycles after its start, expected %0d", name, cycles, latency);
      errors++;
    end
  endtask

  initial begin
    logic signed [WideW-1:0] x_ref;
    logic signed [WideW-1:0] y_ref;
    logic [DividerNumW-1:0] q_ref;
    bit vectoring;

    rotate_start = 1'b0;
    vector_start = 1'b0;
    divide_start = 1'b0;
    x_in = '0;
    y_in = '0;
    angle = '0;
    numer = '0;
    denom = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // both cordic modes
    for (int unsigned k = 0; k < 2 * Vectors; k++) begin
      vectoring = k[0];
      x_in <= pick_data();
      y_in <= pick_data();
      angle <= pick_angle();
      rotate_start <= !vectoring;
      vector_start <= vectoring;
      @(posedge clk);
      rotate_start <= 1'b0;
      vector_start <= 1'b0;
      cordic_ref(vectoring, x_in, y_in, angle, x_ref, y_ref);
      if (vectoring) begin
        expect_done(vector_done, CordicLatency, "vectoring cordic");
      end else begin
        expect_done(rotate_done, CordicLatency, "rotating cordic");
      end
      if (vectoring ? {vector_x, vector_y} !== {x_ref, y_ref} :
          {rotate_x, rotate_y} !== {x_ref, y_ref}) begin
        $error("cordic mode %0d x %0d y %0d angle %h: %0d %0d, expected %0d %0d", vectoring, x_in,
               y_in, angle, vectoring ? vector_x : rotate_x, vectoring ? vector_y : rotate_y,
               x_ref, y_ref);
        errors++;
      end
    end

    // divider, with zero divisors and the widest operands
    for (int unsigned k = 0; k < Vectors; k++) begin
      case (k % 50)
        0: begin
          numer <= DividerNumW'(pick_width($urandom_range(DividerNumW)));
          denom <= '0;
        end
        1: begin
          numer <= '1;
          denom <= DividerDenW'(1);
        end
        2: begin
          numer <= '1;
          denom <= '1;
        end
        default: begin
          numer <= DividerNumW'(pick_width($urandom_range(DividerNumW)));
          denom <= DividerDenW'(pick_width($urandom_range(DividerDenW)));
        end
      endcase
      divide_start <= 1'b1;
      @(posedge clk);
      divide_start <= 1'b0;
      q_ref = divide_ref(numer, denom);
      expect_done(divide_done, DividerLatency, "divider");
      if (quotient !== q_ref) begin
        $error("divide %h / %h: %h, expected %h", numer, denom, quotient, q_ref);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
