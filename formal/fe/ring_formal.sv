module enm_fe_ring_formal
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_free,

    // watched sample and the read data of every other ring word
    input logic [TimeW-1:0] watch,
    input logic [RingWordW-1:0] free_word,

    // ddc side
    input logic bb_valid,
    input logic [SampleW-1:0] bb_sample,
    input logic [TimeW-1:0] bb_count,
    input logic bb_stale,
    input logic corr_ready,
    input logic count_load,

    // correlator reads
    input logic corr_req,
    input logic [RingAddrW-1:0] corr_addr,

    // record queue, output unit and interpolator
    input logic enable,
    input logic rec_valid,
    input record_t rec_in,
    input logic samp_ready,
    input logic farrow_running,
    input logic farrow_done,
    input logic [SampleW-1:0] farrow_result
);

  localparam int unsigned Taps = enm_fe_tables_pkg::FarrowTaps;
  localparam int unsigned AgeW = TimeW + 2;
  localparam logic signed [AgeW-1:0] AgeMax = AgeW'(2 ** (TimeW - 1) - 1);
  localparam logic signed [AgeW-1:0] AgeMin = -AgeW'(2 ** (TimeW - 1));

  // resampler states, as encoded in the unit
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateCheck = 3'd1;
  localparam logic [2:0] StateRun = 3'd2;

  // reset in the first cycle, and at any time after
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q && rst_free;

  enm_fe_bb_if bb ();
  enm_fe_ring_rd_if corr_rd ();
  enm_fe_ring_rd_if resamp_rd ();
  enm_fe_ring_stat_if stat ();
  enm_fe_rec_if rec ();
  enm_fe_samp_if samp ();
  enm_fe_ctrl_if ctrl ();

  assign bb.valid = bb_valid;
  assign bb.sample = bb_sample;
  assign bb.count = bb_count;
  assign bb.stale = bb_stale;
  assign stat.corr_ready = corr_ready;
  assign corr_rd.req = corr_req;
  assign corr_rd.addr = corr_addr;
  assign ctrl.count_load = count_load;
  assign ctrl.enable = enable;
  assign rec.valid = rec_valid;
  assign rec.rec = rec_in;
  assign samp.ready = samp_ready;

  enm_fe_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .bb(bb.sink),
      .corr_rd(corr_rd.ring),
      .resamp_rd(resamp_rd.ring),
      .stat(stat.ring),
      .ctrl(ctrl.ring)
  );

  enm_fe_resamp u_resamp (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rec.sink),
      .rd(resamp_rd.reader),
      .stat(stat.reader),
      .samp(samp.source),
      .ctrl(ctrl.resamp)
  );

  // resampler state
  logic run;
  logic check;
  logic busy;
  logic rec_fire;
  logic [TimeW-1:0] first;

  assign check = u_resamp.state == StateCheck;
  assign run = u_resamp.state == StateRun;
  assign busy = u_resamp.state != StateIdle;
  assign rec_fire = rec.valid && rec.ready;
  assign first = rec_in.start[PosW-1:FracW] - TimeW'(Taps / 2 - 1);

  // ddc rules, kept apart from the ring's state: stale samples only between a count load and
  // the first sample of the new numbering, consecutive counts from that sample on, and a count
  // load only while ENABLE has been clear for a cycle
  logic enable_q;
  logic loaded;
  logic fresh_taken;
  logic [TimeW-1:0] last_count;

  always_ff @(posedge clk) begin
    enable_q <= enable;
  end

  always_ff @(posedge clk) begin
    loaded <= rst_n && (loaded || count_load);
    if (!rst_n || count_load) begin
      fresh_taken <= 1'b0;
    end else if (u_ring.accept && !bb_stale) begin
      fresh_taken <= 1'b1;
    end
    if (u_ring.accept) begin
      last_count <= bb_count;
    end
  end

  assume_stale_first :
  assume property (@(posedge clk) !rst_n || !(bb_valid && bb_stale) ||
      (loaded && !fresh_taken));

  assume_next_count :
  assume property (@(posedge clk) !rst_n || !(u_ring.accept && fresh_taken) ||
      (bb_count == last_count + 1'b1));

  assume_load_disabled :
  assume property (@(posedge clk) !rst_n || !count_load || (!enable && !enable_q));

  // a record exists only after samples of the current numbering were written
  assume_record_filled :
  assume property (@(posedge clk) !rst_n || !rec_fire || fresh_taken);

  // the ram model watches the word of the watched sample
  logic [TimeW-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch;
  end

  assume_watch :
  assume property (@(posedge clk) (watch[RingAddrW:1] == u_ring.u_ram.watch_addr) &&
      (first_q || (watch == watch_q)));

  // true age of the next window sample, taken as the signed difference when the record is
  // taken and followed sample by sample from there
  logic signed [AgeW-1:0] win_age;
  logic signed [AgeW-1:0] win_age_next;
  logic [TimeW-1:0] load_age;

  assign load_age = u_ring.newest_q - first;

  always_comb begin
    if (rec_fire) begin
      win_age_next = AgeW'($signed(load_age));
    end else begin
      win_age_next = win_age;
    end
    win_age_next = win_age_next + AgeW'(u_ring.accept) - AgeW'(u_resamp.shift);
  end

  always_ff @(posedge clk) begin
    win_age <= win_age_next;
  end

  // the specification's range: the true difference stays below 2^31 during a burst
  assume_range :
  assume property (@(posedge clk) !rst_n || !(check || run) || (win_age <= AgeMax));

  // watched sample: not written since reset or the last count load (a stale sample of its
  // count included), held in the hold register, in its ram word, or lost to a later write
  typedef enum logic [1:0] {
    WatchNone = 2'd0,
    WatchHeld = 2'd1,
    WatchRam  = 2'd2,
    WatchLost = 2'd3
  } watch_e;

  watch_e watch_state;
  logic [SampleW-1:0] watch_data;
  logic watch_accept;
  logic watch_word_write;

  assign watch_accept = u_ring.accept && !bb_stale && (bb_count == watch);
  assign watch_word_write = u_ring.write_word && (u_ring.write_addr == watch[RingAddrW:1]);

  always_ff @(posedge clk) begin
    if (!rst_n || count_load) begin
      watch_state <= WatchNone;
    end else if (watch_accept) begin
      watch_state <= watch[0] ? WatchRam : WatchHeld;
    end else if ((watch_state == WatchHeld) && u_ring.accept) begin
      watch_state <= (bb_count == watch + 1'b1) ? WatchRam : WatchLost;
    end else if ((watch_state == WatchRam) && watch_word_write) begin
      watch_state <= WatchLost;
    end
    if (watch_accept) begin
      watch_data <= bb_sample;
    end
  end

  logic [TimeW-1:0] watch_age;
  logic [SampleW-1:0] watch_word_half;
  logic watch_present;

  assign watch_age = u_ring.newest_q - watch;
  assign watch_word_half = watch[0] ? u_ring.u_ram.watch_word[RingWordW-1:SampleW] :
      u_ring.u_ram.watch_word[SampleW-1:0];
  assign watch_present = (watch_state == WatchHeld) || (watch_state == WatchRam);

  // fetch bookkeeping
  logic [3:0] in_flight_samples;
  logic [3:0] fetched;
  logic [TimeW-1:0] fetch_count;
  logic signed [AgeW-1:0] fetch_age;
  logic [FillW-1:0] limit;

  assign in_flight_samples = !u_resamp.u_fetch.in_flight ? 4'd0 :
      (!u_resamp.u_fetch.tag_odd && u_resamp.u_fetch.tag_pair) ? 4'd2 : 4'd1;
  assign fetched = 4'(u_resamp.u_fetch.count) + in_flight_samples;
  assign fetch_count = u_resamp.u_fetch.next_count;
  assign fetch_age = win_age - AgeW'(fetched);
  assign limit = (u_ring.fill_q < FillW'(RingSafe)) ? u_ring.fill_q : FillW'(RingSafe);

  logic signed [AgeW-1:0] limit_age;

  assign limit_age = AgeW'(limit);

  // ring rule properties
  always_comb begin
    if (rst_n) begin
      // every sample entering the window is the one written for its count, never one
      // read from an overwritten word
      f_entry_data :
      assert (!(u_resamp.shift && (u_resamp.win_next == watch)) ||
          (watch_present && (u_resamp.head == watch_data)));

      // every word read is taken only for samples it still holds
      f_read_fresh :
      assert (!(resamp_rd.req && resamp_rd.gnt && ((fetch_count == watch) ||
          (u_resamp.u_fetch.take_pair && (fetch_count + 1'b1 == watch)))) || watch_present);

      // a needed sample that was written and then overwritten cuts the burst at once
      f_cut_lost :
      assert (!(u_resamp.wants_sample && (u_resamp.win_next == watch) &&
          (watch_state == WatchLost) && (win_age >= 0)) || u_resamp.ring_cut);

      f_drop_lost :
      assert (!(check && (u_resamp.win_next == watch) && (watch_state == WatchLost) &&
          (win_age >= 0)) || u_resamp.drop);

      // the window and fetch compares give the answer of the true difference
      f_window_compare :
      assert (!(check || run) || ((u_resamp.win_readable == ((win_age >= 0) &&
          (win_age < limit_age))) && (u_resamp.win_stale == (win_age >= limit_age))));

      f_fetch_compare :
      assert (!run || ((u_resamp.u_fetch.next_readable == ((fetch_age >= 0) &&
          (fetch_age < limit_age))) && (u_resamp.u_fetch.next_partner ==
          ((fetch_age >= 1) && (fetch_age < limit_age)))));
    end
  end

  // invariants of the ring
  always_comb begin
    if (rst_n) begin
      i_fill_limit : assert (u_ring.fill_q <= FillW'(RingSamples));

      i_hold_newest :
      assert (!u_ring.hold_valid_q || (!u_ring.newest_q[0] &&
          (u_ring.hold_addr_q == u_ring.newest_q[RingAddrW:1])));

      i_watch_none : assert ((watch_state != WatchNone) || (watch_age >= TimeW'(u_ring.fill_q)));

      i_watch_held :
      assert ((watch_state != WatchHeld) || (!watch[0] && (u_ring.newest_q == watch) &&
          u_ring.hold_valid_q && (u_ring.hold_q == watch_data) && (u_ring.fill_q != '0)));

      i_watch_ram :
      assert ((watch_state != WatchRam) || ((watch_word_half == watch_data) &&
          (watch_age <= (watch[0] ? TimeW'(RingSamples - 1) : TimeW'(RingSamples))) &&
          (watch[0] || (watch_age != '0)) && ((watch_age < TimeW'(u_ring.fill_q)) ||
          (u_ring.fill_q == FillW'(RingSamples)))));

      i_watch_lost : assert ((watch_state != WatchLost) || (watch_age >= TimeW'(RingSamples)));

      i_watch_filled : assert ((watch_state == WatchNone) || (u_ring.fill_q != '0));

      i_fresh_filled : assert (fresh_taken == (u_ring.fill_q != '0));

      i_fresh_newest : assert (!fresh_taken || (last_count == u_ring.newest_q));
    end
  end

  // fill: the samples of the current numbering, saturating
  logic [FillW-1:0] fill_model;

  always_ff @(posedge clk) begin
    if (!rst_n || count_load) begin
      fill_model <= '0;
    end else if (u_ring.accept && !bb_stale && (fill_model != FillW'(RingSamples))) begin
      fill_model <= fill_model + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_fill_count : assert (u_ring.fill_q == fill_model);

      f_stale_empty : assert (!(u_ring.accept && bb_stale) || (u_ring.fill_q == '0));
    end
  end

  // invariants of the resampler
  logic [1:0] slot_offset[4];
  logic [TimeW-1:0] slot_count[4];

  for (genvar j = 0; j < 4; j++) begin : g_slots
    assign slot_offset[j] = 2'(j) - u_resamp.u_fetch.rd_ptr;
    assign slot_count[j] = u_resamp.win_next + TimeW'(slot_offset[j]);

    always_comb begin
      if (rst_n) begin
        i_buffer_data :
        assert (!((check || run) && (3'(slot_offset[j]) < u_resamp.u_fetch.count) &&
            (slot_count[j] == watch)) || (u_resamp.u_fetch.buffer[j] == watch_data));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      i_quiet : assert (!(!busy || check) || !u_resamp.u_fetch.in_flight);

      i_check_empty :
      assert (!check || ((u_resamp.u_fetch.count == '0) && (fetch_count == u_resamp.win_next)));

      i_pointers :
      assert (u_resamp.u_fetch.wr_ptr == u_resamp.u_fetch.rd_ptr + 2'(u_resamp.u_fetch.count));

      i_room : assert (fetched <= 4'd4);

      i_in_flight :
      assert (u_resamp.u_fetch.in_flight == ((u_ring.resamp_pipe_q != '0) ||
          u_ring.resamp_rvalid_q));

      i_accounting :
      assert (!busy || (fetch_count == u_resamp.win_next + TimeW'(fetched)));

      i_filled : assert (!(check || run) || (u_ring.fill_q != '0));

      i_win_age :
      assert (!(check || run) || ((win_age[TimeW-1:0] == u_ring.newest_q - u_resamp.win_next) &&
          (win_age >= AgeMin) && ((fetched == '0) || (fetch_age >= -1))));
    end
  end

endmodule
