module enm_fe_resamp_fetch
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic [TimeW-1:0] first,
    input logic run,
    input logic pop,
    output logic head_valid,
    output logic [SampleW-1:0] head,
    output logic busy,
    enm_fe_ring_rd_if.reader rd,
    enm_fe_ring_stat_if.reader stat
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);

  logic [TimeW-1:0] next_count;
  logic in_flight;
  logic tag_odd;
  logic tag_pair;

  logic [SampleW-1:0] buffer[Depth];
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW:0] count;

  logic next_readable;
  logic next_partner;
  logic grant;
  logic take_pair;
  logic returned;
  logic [1:0] pushed;

  // unused ring-rule outputs
  /* verilator lint_off PINCONNECTEMPTY */
  enm_fe_resamp_age u_age (
      .newest(stat.newest),
      .fill(stat.fill),
      .count(next_count),
      .written(),
      .readable(next_readable),
      .stale(),
      .partner(next_partner)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // one read in flight covers the ring's frame, because the data returns before the next slot
  assign rd.req = run && !in_flight && (count <= (PtrW + 1)'(Depth - 2)) && next_readable;
  assign rd.addr = next_count[RingAddrW:1];

  assign grant = rd.req && rd.gnt;
  assign take_pair = !next_count[0] && next_partner;
  assign returned = in_flight && rd.rvalid;

  always_comb begin
    pushed = 2'd0;
    if (returned) begin
      pushed = (!tag_odd && tag_pair) ? 2'd2 : 2'd1;
    end
  end

  // read issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
    end else if (grant) begin
      in_flight <= 1'b1;
    end else if (returned) begin
      in_flight <= 1'b0;
    end
  end

  // The low half one and two ahead and the high half one ahead are registered a cycle after
  // each change, which is safe because grants are at least four cycles apart and the first
  // comes two cycles after the load. A grant then only selects among registers.
  localparam int unsigned HalfW = TimeW / 2;

  logic [HalfW:0] low_one_q;
  logic [HalfW:0] low_two_q;
  logic [HalfW-1:0] high_one_q;
  logic low_wraps;

  always_ff @(posedge clk) begin
    low_one_q  <= {1'b0, next_count[HalfW-1:0]} + 1'b1;
    low_two_q  <= {1'b0, next_count[HalfW-1:0]} + (HalfW + 1)'(2);
    high_one_q <= next_count[TimeW-1:HalfW] + 1'b1;
  end

  assign low_wraps = take_pair ? low_two_q[HalfW] : low_one_q[HalfW];

  always_ff @(posedge clk) begin
    if (load) begin
      next_count <= first;
    end else if (grant) begin
      next_count <= {
        low_wraps ? high_one_q : next_count[TimeW-1:HalfW],
        take_pair ? low_two_q[HalfW-1:0] : low_one_q[HalfW-1:0]
      };
      tag_odd <= next_count[0];
      tag_pair <= take_pair;
    end
  end

  // sample buffer
  always_ff @(posedge clk) begin
    if (returned) begin
      if (tag_odd) begin
        buffer[wr_ptr] <= rd.rdata[RingWordW-1:SampleW];
      end else begin
        buffer[wr_ptr] <= rd.rdata[SampleW-1:0];
        if (tag_pair) begin
          buffer[wr_ptr+1'b1] <= rd.rdata[RingWordW-1:SampleW];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PtrW'(pushed);
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + (PtrW + 1)'(pushed) - (PtrW + 1)'(pop);
    end
  end

  assign head_valid = count != '0;
  assign head = buffer[rd_ptr];
  assign busy = in_flight;

endmodule
