module enm_bf_out
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_bf_ctrl_if.out ctrl,
    enm_bf_pass_if.out pass,
    enm_bf_beam_if.sink beam,
    output logic m_beam_tvalid,
    input logic m_beam_tready,
    output logic [SampleW-1:0] m_beam_tdata,
    output logic [BeamW-1:0] m_beam_tdest,
    output logic m_beam_tuser,
    output logic m_beam_tlast
);

  localparam int unsigned GroupCountW = OutGroupW + 1;
  localparam int unsigned FifoCountW = OutAddrW + 1;

  typedef struct packed {
    logic [SampleW-1:0] sample;
    logic [BeamW-1:0] beam;
    logic mark;
    logic last;
  } beat_t;

  typedef struct packed {
    logic kept;
    logic mark;
    logic [Beams-1:0] mask;
  } group_t;

  // places
  logic [GroupCountW-1:0] groups_q;
  logic room;
  logic keep;
  logic drop;
  logic group_done;

  // sticky mark
  logic mark_q;
  logic mark_set;

  // group of the latest take, and of the beats arriving now
  group_t taken_q;
  group_t filling_q;
  group_t filling;

  // fifo
  beat_t mem_q[OutDepth];
  logic [OutAddrW-1:0] wr_ptr_q;
  logic [OutAddrW-1:0] rd_ptr_q;
  logic [FifoCountW-1:0] count_q;
  logic push;
  logic pop;
  beat_t push_beat;
  beat_t next_head;
  beat_t head_q;
  logic head_valid_q;

  // the clip flag is counted by the control unit
  logic unused_clip;

  assign unused_clip = beam.clip;

  // place or drop at the take
  assign room = groups_q < GroupCountW'(OutGroups);
  assign keep = pass.take && room;
  assign drop = pass.take && !room;
  assign ctrl.ev_drop = drop;

  assign pop = head_valid_q && m_beam_tready;
  assign group_done = pop && head_q.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups_q <= '0;
    end else begin
      groups_q <= groups_q + GroupCountW'(keep) - GroupCountW'(group_done);
    end
  end

  // mark
  assign mark_set = ctrl.ev_overrun || ctrl.ev_frame_err || ctrl.ev_commit_done ||
      ctrl.enable_rise || drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
    end else begin
      mark_q <= mark_set || (mark_q && !keep);
    end
  end

  // Beam 7 of a pass can arrive after the next take, so the group moves from the take's
  // context to the filling one with its beam 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q   <= '0;
      filling_q <= '0;
    end else begin
      if (pass.take) begin
        taken_q <= '{kept: room, mark: mark_q, mask: pass.beam_mask};
      end
      if (beam.valid && (beam.beam == '0)) begin
        filling_q <= taken_q;
      end
    end
  end

  assign filling = (beam.beam == '0) ? taken_q : filling_q;

  // fifo write
  assign push = beam.valid && filling.kept && filling.mask[beam.beam];

  always_comb begin
    push_beat.sample = beam.sample;
    push_beat.beam   = beam.beam;
    push_beat.mark   = filling.mark;
    push_beat.last   = (filling.mask >> beam.beam) == Beams'(1);
  end

  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + OutAddrW'(push);
      rd_ptr_q <= rd_ptr_q + OutAddrW'(pop);
      count_q  <= count_q + FifoCountW'(push) - FifoCountW'(pop);
    end
  end

  // Head register, a copy of the oldest entry. The next head is chosen before the pop, so
  // tready only selects between holding and loading.
  assign next_head = (count_q > FifoCountW'(1)) ? mem_q[rd_ptr_q+OutAddrW'(1)] : push_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (pop) begin
      head_valid_q <= (count_q > FifoCountW'(1)) || push;
    end else begin
      head_valid_q <= head_valid_q || push;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || !head_valid_q) begin
      head_q <= next_head;
    end
  end

  // stream
  // valid is gated by reset itself, so no beat is offered in a cycle in which reset is asserted
  assign m_beam_tvalid = head_valid_q && rst_n;
  assign m_beam_tdata  = head_q.sample;
  assign m_beam_tdest  = head_q.beam;
  assign m_beam_tuser  = head_q.mark;
  assign m_beam_tlast  = head_q.last;

endmodule
