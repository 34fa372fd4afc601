module enm_fe_out_chk
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tvalid,
    input logic tready,
    input logic [31:0] tdata,
    input logic [BbUserW-1:0] tuser,
    input logic tlast,
    input logic rot_start,
    input logic rot_done,
    input logic samp_valid,
    input logic samp_ready,
    input logic samp_start,
    input logic samp_last,
    input logic samp_cut,
    input logic [SeqW-1:0] samp_seq,
    input logic [LengthW-1:0] samp_length
);

  localparam int unsigned BeatCountW = LengthW + 1;

  logic fire;
  assign fire = tvalid && tready;

  // stream rules
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      {tdata, tuser, tlast}
  ));

  // burst framing, read back from the stream itself
  logic in_burst;
  logic [BeatCountW-1:0] beat;
  logic [LengthW-1:0] length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      beat <= '0;
    end else if (fire) begin
      if (tuser[UserStart]) begin
        in_burst <= 1'b1;
        beat <= BeatCountW'(1);
      end else begin
        beat <= beat + 1'b1;
        if (tlast) begin
          in_burst <= 1'b0;
        end
      end
      if (beat == BeatCountW'(2)) begin
        length <= tdata[LengthW-1:0];
      end
    end
  end

  a_start_outside :
  assert property (@(posedge clk) disable iff (!rst_n) fire && tuser[UserStart] |-> !in_burst);

  a_beat_inside :
  assert property (@(posedge clk) disable iff (!rst_n) fire && !tuser[UserStart] |-> in_burst);

  a_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && tuser[UserStart] |-> tdata[31:24] == HeaderMarker && tdata[23:19] == '0 && !tlast &&
      !tuser[UserAbort]);

  a_header_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && in_burst && beat < BeatCountW'(HeaderBeats) |-> tuser == '0 && !tlast);

  a_length_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && in_burst && beat == BeatCountW'(2) |-> tdata[LengthW-1:0] != '0);

  a_full_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && in_burst && beat >= BeatCountW'(HeaderBeats) && !tuser[UserAbort] |->
      tlast == (beat == BeatCountW'(HeaderBeats) + BeatCountW'(length) - 1'b1));

  a_cut_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && tuser[UserAbort] |-> in_burst && tlast && beat >= BeatCountW'(HeaderBeats) &&
      tdata == 32'(beat - BeatCountW'(HeaderBeats)) && tdata < 32'(length));

  // Records taken from the resampler, oldest first, until their last beat leaves on m_bb. The
  // newest takes the samples and the cut beat.
  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [LengthW-1:0] length;
    logic [LengthW-1:0] samples;
    logic last;
    logic cut;
  } taken_t;

  logic samp_fire;
  logic [1:0] taken_count;
  taken_t [1:0] taken;
  logic [1:0] taken_left;
  taken_t [1:0] taken_next;
  logic newest;

  assign samp_fire = samp_valid && samp_ready;
  assign newest = taken_count == 2'd2;

  always_comb begin
    taken_next = taken;
    taken_left = taken_count;
    if (samp_fire && !samp_start && (taken_count != '0)) begin
      if (samp_cut) begin
        taken_next[newest].cut = 1'b1;
      end else begin
        taken_next[newest].samples = taken[newest].samples + 1'b1;
        taken_next[newest].last = samp_last;
      end
    end
    if (fire && tlast && (taken_count != '0)) begin
      taken_next[0] = taken_next[1];
      taken_left = taken_count - 1'b1;
    end
    if (samp_fire && samp_start) begin
      taken_next[taken_left[0]] = '{
          seq: samp_seq,
          length: samp_length,
          samples: '0,
          last: 1'b0,
          cut: 1'b0
      };
      taken_left = taken_left + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count <= '0;
    end else begin
      taken_count <= taken_left;
    end
    taken <= taken_next;
  end

  a_taken_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      samp_fire && samp_start |-> taken_left <= 2'd2);

  a_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      samp_fire && !samp_start |-> taken_count != '0);

  // bursts leave in the order their start beats were taken, each with its own record
  a_header_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && tuser[UserStart] |-> taken_count != '0 && tdata[SeqW-1:0] == taken[0].seq);

  a_header_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && in_burst && beat == BeatCountW'(2) |-> tdata[LengthW-1:0] == taken[0].length);

  a_end_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fire && tlast |-> taken_count != '0 &&
      (tuser[UserAbort] ? taken[0].cut && tdata[LengthW-1:0] == taken[0].samples :
      taken[0].last && !taken[0].cut && beat == BeatCountW'(HeaderBeats) +
      BeatCountW'(taken[0].samples) - 1'b1));

  // rotator
  localparam int unsigned AgeW = $clog2(CordicLatency + 1);

  logic [AgeW-1:0] rot_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rot_age <= '0;
    end else if (rot_start) begin
      rot_age <= AgeW'(1);
    end else if (rot_age == AgeW'(CordicLatency)) begin
      rot_age <= '0;
    end else if (rot_age != '0) begin
      rot_age <= rot_age + 1'b1;
    end
  end

  a_rotator_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) rot_done == (rot_age == AgeW'(CordicLatency)));

  a_rotator_single :
  assert property (@(posedge clk) disable iff (!rst_n) rot_start |-> rot_age == '0 || rot_done);

endmodule

bind enm_fe_out enm_fe_out_chk u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_bb.tvalid),
    .tready(m_bb.tready),
    .tdata(m_bb.tdata),
    .tuser(m_bb.tuser),
    .tlast(m_bb.tlast),
    .rot_start(take_sample),
    .rot_done(rot_done),
    .samp_valid(samp.valid),
    .samp_ready(samp.ready),
    .samp_start(samp.start),
    .samp_last(samp.last),
    .samp_cut(samp.cut),
    .samp_seq(samp.rec.seq),
    .samp_length(samp.rec.length)
);
