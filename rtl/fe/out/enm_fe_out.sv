module enm_fe_out
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_fe_samp_if.sink samp,
    enm_axis_if.source m_bb
);

  localparam int unsigned RotW = 18;
  localparam int unsigned RotOutW = RotW + 2;
  localparam int unsigned RotGainShift = 2;
  localparam int unsigned BeatW = 32;
  localparam int unsigned HeaderIndexW = $clog2(HeaderBeats);

  typedef enum logic [1:0] {
    OutIdle   = 2'd0,
    OutHeader = 2'd1,
    OutBody   = 2'd2
  } out_state_e;

  function automatic logic signed [IqW-1:0] round_rotated(input logic signed [RotOutW-1:0] value);
    logic signed [RotOutW:0] sum;
    logic signed [RotOutW-RotGainShift:0] shifted;
    sum = value + 2;
    shifted = (RotOutW - RotGainShift + 1)'(sum >>> RotGainShift);
    if (shifted > $signed((RotOutW - RotGainShift + 1)'(2 ** (IqW - 1) - 1))) begin
      return IqW'(2 ** (IqW - 1) - 1);
    end else if (shifted < -$signed((RotOutW - RotGainShift + 1)'(2 ** (IqW - 1)))) begin
      return IqW'(-(2 ** (IqW - 1)));
    end
    return shifted[IqW-1:0];
  endfunction

  out_state_e state;
  logic [HeaderIndexW-1:0] header_index;
  logic [BeatW-1:0] header[HeaderBeats];
  logic [PhaseW-1:0] rot_inc;
  logic [PhaseW-1:0] theta;

  logic take_start;
  logic take_sample;
  logic take_cut;
  logic beat_free;

  // rotator
  logic rotating;
  logic rot_done;
  logic pending;
  logic pending_last;
  logic result_valid;
  logic result_last;
  logic signed [RotOutW-1:0] rot_x;
  logic signed [RotOutW-1:0] rot_y;

  // the start position is the resampler's alone
  logic unused_start;

  assign unused_start = ^samp.rec.start;

  // output register
  logic bb_valid;
  logic [BeatW-1:0] bb_data;
  logic [BbUserW-1:0] bb_user;
  logic bb_last;
  logic load_header;
  logic load_result;
  logic load_cut;

  assign beat_free = !bb_valid || m_bb.tready;
  assign result_valid = rot_done || pending;
  assign result_last = pending_last;

  // one sample in the rotator or waiting for the output register at a time
  always_comb begin
    samp.ready = 1'b0;
    if (rst_n && samp.valid) begin
      if (samp.start) begin
        samp.ready = state == OutIdle;
      end else if (samp.cut) begin
        samp.ready = (state == OutBody) && !rotating && !result_valid && !bb_valid;
      end else begin
        samp.ready = (state != OutIdle) && !rotating && !result_valid;
      end
    end
  end

  assign take_start = samp.valid && samp.ready && samp.start;
  assign take_cut = samp.valid && samp.ready && samp.cut;
  assign take_sample = samp.valid && samp.ready && !samp.start && !samp.cut;

  assign load_header = (state == OutHeader) && beat_free;
  assign load_result = (state == OutBody) && result_valid && beat_free;
  assign load_cut = take_cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= OutIdle;
      header_index <= '0;
    end else begin
      unique case (state)
        OutIdle: begin
          if (take_start) begin
            state <= OutHeader;
            header_index <= '0;
          end
        end
        OutHeader: begin
          if (load_header) begin
            header_index <= header_index + 1'b1;
            if (header_index == HeaderIndexW'(HeaderBeats - 1)) begin
              state <= OutBody;
            end
          end
        end
        OutBody: begin
          if ((load_result && result_last) || load_cut) begin
            state <= OutIdle;
          end
        end
        default: state <= OutIdle;
      endcase
    end
  end

  // header words
  always_ff @(posedge clk) begin
    if (take_start) begin
      header[0] <= {HeaderMarker, (BeatW - 8 - ClassW - SeqW)'(0), samp.rec.cls, samp.rec.seq};
      header[1] <= samp.rec.first_time[PosW-1:FracW];
      header[2] <= {samp.rec.first_time[FracW-1:0], samp.rec.length};
      header[3] <= samp.rec.step;
      header[4] <= samp.rec.doppler;
      header[5] <= samp.rec.metric1[MetricW-1-:BeatW];
      header[6] <= samp.rec.metric2[MetricW-1-:BeatW];
      header[7] <= samp.rec.energy[EnergyW-1-:BeatW];
      rot_inc   <= samp.rec.rot_inc;
    end
  end

  // theta_j = j * rot, stepped two cycles after the sample to keep the handshake off
  // the adder, which is safe because the next sample waits for the rotator. The sum is
  // formed in halves over two cycles, and a start beat leaves it two cycles to settle
  // before the first sample can step theta.
  localparam int unsigned HalfW = PhaseW / 2;

  logic [PhaseW-1:0] theta_next;
  logic [HalfW:0] theta_low_q;
  logic [HalfW-1:0] theta_high_q;
  logic [1:0] advance;

  always_ff @(posedge clk) begin
    theta_low_q  <= {1'b0, theta[HalfW-1:0]} + {1'b0, rot_inc[HalfW-1:0]};
    theta_high_q <= theta[PhaseW-1:HalfW] + rot_inc[PhaseW-1:HalfW] + HalfW'(theta_low_q[HalfW]);
  end

  assign theta_next = {theta_high_q, theta_low_q[HalfW-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= '0;
    end else begin
      advance <= {advance[0] && !take_start, take_sample};
    end
  end

  always_ff @(posedge clk) begin
    if (take_start) begin
      theta <= '0;
    end else if (advance[1]) begin
      theta <= theta_next;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  enm_fe_cordic #(
      .DataW(RotW),
      .Vectoring(1'b0)
  ) u_rotator (
      .clk  (clk),
      .rst_n(rst_n),
      .start(take_sample),
      .x_in (RotW'(samp.sample_i) <<< RotGainShift),
      .y_in (RotW'(samp.sample_q) <<< RotGainShift),
      .angle(theta),
      .busy (),
      .done (rot_done),
      .x_out(rot_x),
      .y_out(rot_y)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the rotator holds its result until the output register takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotating <= 1'b0;
      pending  <= 1'b0;
    end else begin
      if (take_sample) begin
        rotating <= 1'b1;
      end else if (rot_done) begin
        rotating <= 1'b0;
      end
      if (load_result) begin
        pending <= 1'b0;
      end else if (rot_done) begin
        pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_sample) begin
      pending_last <= samp.last;
    end
  end

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bb_valid <= 1'b0;
    end else if (load_header || load_result || load_cut) begin
      bb_valid <= 1'b1;
    end else if (m_bb.tready) begin
      bb_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_header) begin
      bb_data <= header[header_index];
      bb_user <= (header_index == '0) ? BbUserW'(1 << UserStart) : '0;
      bb_last <= 1'b0;
    end else if (load_result) begin
      bb_data <= {round_rotated(rot_y), round_rotated(rot_x)};
      bb_user <= '0;
      bb_last <= result_last;
    end else if (load_cut) begin
      bb_data <= {(BeatW - LengthW)'(0), samp.delivered};
      bb_user <= BbUserW'(1 << UserAbort);
      bb_last <= 1'b1;
    end
  end

  assign m_bb.tvalid = bb_valid;
  assign m_bb.tdata  = bb_data;
  assign m_bb.tuser  = bb_user;
  assign m_bb.tlast  = bb_last;

endmodule
