module enm_fe_records_counters_props
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ApbAddrW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pslverr,

    input logic ev_sync,
    input logic ev_busy,
    input logic ev_cut_queue,
    input logic ev_cut_burst,

    input logic [CounterW-1:0] syncs,
    input logic [CounterW-1:0] busy,
    input logic [CounterW-1:0] cut
);

  localparam logic [CounterW-1:0] CounterMax = '1;

  function automatic logic [CounterW-1:0] count_up(input logic [CounterW-1:0] value,
                                                   input logic [1:0] events);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + (CounterW + 1)'(events);
    return sum[CounterW] ? CounterMax : sum[CounterW-1:0];
  endfunction

  // an access phase follows a setup phase seen out of reset
  logic setup_q;
  logic access;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= psel && !penable;
    end
  end

  assign access = rst_n && setup_q && psel && penable;

  // a one in the low byte of a COUNTER_CLEAR write clears that counter
  logic [NumCounters-1:0] clear;

  assign clear = (access && pwrite && (paddr == RegCounterClear) && pstrb[0]) ?
      pwdata[NumCounters-1:0] : '0;

  // the outcomes counted since reset or the last clear, saturating
  logic [CounterW-1:0] syncs_model;
  logic [CounterW-1:0] busy_model;
  logic [CounterW-1:0] cut_model;

  always_ff @(posedge clk) begin
    if (!rst_n || clear[EvSync]) begin
      syncs_model <= '0;
    end else begin
      syncs_model <= count_up(syncs_model, 2'(ev_sync));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear[EvBusy]) begin
      busy_model <= '0;
    end else begin
      busy_model <= count_up(busy_model, 2'(ev_busy));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear[EvCut]) begin
      cut_model <= '0;
    end else begin
      cut_model <= count_up(cut_model, 2'(ev_cut_queue) + 2'(ev_cut_burst));
    end
  end

  function automatic logic read_of(input logic [ApbAddrW-1:0] address);
    return access && !pwrite && (paddr == address);
  endfunction

  f_syncs :
  assert property (@(posedge clk) !rst_n || (syncs == syncs_model));

  f_busy :
  assert property (@(posedge clk) !rst_n || (busy == busy_model));

  f_cut :
  assert property (@(posedge clk) !rst_n || (cut == cut_model));

  f_syncs_read :
  assert property (@(posedge clk) !read_of(
      RegCounterBase + ApbAddrW'(4 * EvSync)
  ) || (!pslverr && prdata == 32'(syncs_model)));

  f_busy_read :
  assert property (@(posedge clk) !read_of(
      RegCounterBase + ApbAddrW'(4 * EvBusy)
  ) || (!pslverr && prdata == 32'(busy_model)));

  f_cut_read :
  assert property (@(posedge clk) !read_of(
      RegCounterBase + ApbAddrW'(4 * EvCut)
  ) || (!pslverr && prdata == 32'(cut_model)));

endmodule
