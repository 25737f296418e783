// Dispatcher, governor and ROB with behavioural cores under a steady frame load.
module btn_disp_tb
  import btn_pkg::*;
#(
    parameter int BUILD = BUILD_TRX,
    parameter int Z = 4,
    parameter int NUM_CORES = 8,
    parameter int SLOTS = 4,
    parameter int ROWS = 10,  // rate 3/4
    parameter int PERIOD = 5,  // cycles between arrivals over both streams
    parameter int FRAMES = 2000,
    parameter int PARK_CORE = -1,  // a core parked from the start, or none
    parameter bit PARK_AFTER_DECISION = 1'b0,  // park the core of some decisions a cycle later
    parameter int ITER_BASE = 2,  // iterations drawn from ITER_BASE + [0, ITER_SPAN)
    parameter int ITER_SPAN = 4,
    parameter bit HARQ = 1'b0  // HARQ status per entry in the ROB
);

  localparam int LBUF_SLOTS = 16;
  localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS);
  localparam int LBUF_OCC_W = $clog2(LBUF_SLOTS + 1);
  localparam int ROB_DEPTH = 72;
  localparam int ROB_OCC_W = $clog2(ROB_DEPTH + 1);
  localparam int BEAT_W = COLS_PER_BEAT * Z;
  localparam int STREAMS_USED = (BUILD == BUILD_RX2) ? 2 : 1;
  localparam int TIMEOUT = FRAMES * PERIOD * 4 + 20000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  // LLR BUFFER MODEL
  // Frames arrive every PERIOD cycles, alternating between the streams in
  // RX2, and take a buffer slot until the dispatcher frees it. An arrival
  // with no free slot waits, which stands for TREADY low.
  logic        [ NUM_STREAMS-1:0]                  head_valid;
  logic        [ NUM_STREAMS-1:0][LBUF_SLOT_W-1:0] head_slot;
  frame_desc_t [ NUM_STREAMS-1:0]                  head_desc;
  logic        [ NUM_STREAMS-1:0]                  head_pop;
  logic                                            lbuf_free;
  logic        [ LBUF_SLOT_W-1:0]                  lbuf_free_slot;
  logic        [ NUM_STREAMS-1:0][ LBUF_OCC_W-1:0] occupancy;
  logic        [  LBUF_SLOTS-1:0]                  slot_used_r;
  logic        [  LBUF_SLOTS-1:0]                  slot_stream_r;
  int                                              queue     [NUM_STREAMS] [$];
  int                                              seq_in    [NUM_STREAMS];
  int                                              arrived;
  int                                              next_arrival;
  int                                              cycle;
  int                                              stall_cycles;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      head_valid[s]           = queue[s].size() > 0;
      head_slot[s]            = head_valid[s] ? LBUF_SLOT_W'(queue[s][0]) : '0;
      head_desc[s]            = '0;
      head_desc[s].stream     = 1'(s);
      head_desc[s].max_iter   = ITER_W'(MAX_ITER);
      head_desc[s].early_term = 1'b1;
      occupancy[s]            = '0;
    end
    for (int slot = 0; slot < LBUF_SLOTS; slot++) begin
      if (slot_used_r[slot]) begin
        occupancy[slot_stream_r[slot]] = occupancy[slot_stream_r[slot]] + 1'b1;
      end
    end
  end

  // The entry field carries a sequence number per stream, so the egress
  // order can be checked. With HARQ the status field carries another
  // function of it, which the ROB must deliver beside the egress status.
  int head_seq[NUM_STREAMS][$];

  function automatic harq_status_t harq_of(input int seq);
    return HARQ ? harq_status_t'(8'(seq * 37 + 11)) : '0;
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (head_seq[s].size() > 0) begin
        head_desc[s].entry = ENTRY_W'(head_seq[s][0]);
        head_desc[s].harq  = harq_of(head_seq[s][0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_used_r  <= '0;
      arrived      <= 0;
      next_arrival <= 0;
      cycle        <= 0;
      stall_cycles <= 0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        queue[s].delete();
        head_seq[s].delete();
        seq_in[s] = 0;
      end
    end else begin
      logic [LBUF_SLOTS-1:0] used;
      used  = slot_used_r;
      cycle <= cycle + 1;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (head_pop[s]) begin
          void'(queue[s].pop_front());
          void'(head_seq[s].pop_front());
        end
      end
      if (lbuf_free) begin
        used[lbuf_free_slot] = 1'b0;
      end
      if ((arrived < FRAMES) && (cycle >= next_arrival)) begin
        int free_slot;
        int stream;
        free_slot = -1;
        stream = (STREAMS_USED == 2) ? (arrived % 2) : 0;
        for (int slot = LBUF_SLOTS - 1; slot >= 0; slot--) begin
          if (!slot_used_r[slot]) begin
            free_slot = slot;
          end
        end
        if (free_slot >= 0) begin
          used[free_slot] = 1'b1;
          slot_stream_r[free_slot] <= 1'(stream);
          queue[stream].push_back(free_slot);
          head_seq[stream].push_back(seq_in[stream]);
          seq_in[stream] = seq_in[stream] + 1;
          arrived      <= arrived + 1;
          next_arrival <= next_arrival + PERIOD;
        end else if (arrived > 0) begin
          stall_cycles <= stall_cycles + 1;
        end
      end
      slot_used_r <= used;
    end
  end

  // CODE TABLE
  code_cfg_t [NUM_BANKS-1:0][MAX_CODES-1:0] code_cfg;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 0; n < MAX_CODES; n++) begin
        code_cfg[b][n]       = '0;
        code_cfg[b][n].valid = 1'b1;
        code_cfg[b][n].rows  = ROWS_W'(ROWS);
      end
    end
  end

  // DISPATCHER
  logic                                                          rob_alloc_ready;
  logic         [                TAG_W-1:0]                      rob_alloc_tag;
  logic                                                          rob_alloc;
  rob_alloc_t                                                    rob_alloc_info;
  logic         [          NUM_STREAMS-1:0][ROB_OCC_W-1:0]       rob_held;
  logic         [          NUM_STREAMS-1:0]                      core_wait;
  logic         [            NUM_CORES-1:0]                      core_park;
  logic         [            NUM_CORES-1:0]                      stage_free;
  logic         [            NUM_CORES-1:0][    SLOTS-1:0]       slot_free;
  logic         [            NUM_CORES-1:0]                      core_idle;
  logic         [            NUM_CORES-1:0]                      slot_release;
  logic         [            NUM_CORES-1:0]                      slot_release_stream;
  logic         [            NUM_CORES-1:0][   STOP_W-1:0]       next_stop;
  logic         [            NUM_CORES-1:0]                      load_valid;
  logic         [                      1:0]                      load_beat;
  logic         [COLS_PER_BEAT*Z*LLR_W-1:0]                      load_llr;
  row_t         [        ROWS_PER_BEAT-1:0]                      load_rows;
  core_frame_t                                                   load_frame;
  logic         [            NUM_CORES-1:0]                      core_loading;
  logic         [          NUM_STREAMS-1:0][   ITER_W-1:0]       limit;
  logic         [            NUM_CORES-1:0]                      core_done;
  logic         [            NUM_CORES-1:0]                      unload_start;
  logic         [            NUM_CORES-1:0]                      unload_valid;
  logic         [            NUM_CORES-1:0][          1:0]       unload_beat;
  logic         [            NUM_CORES-1:0][   BEAT_W-1:0]       unload_data;
  core_status_t [            NUM_CORES-1:0]                      unload_status;

  // PARKING
  // A core may be parked in the cycle after a decision for it, for 40 to 199
  // cycles, with at most three cores parked at a time.
  logic [NUM_CORES-1:0]       late_park_r;
  int                         unpark_at   [NUM_CORES];
  int                         late_parks;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_park_r <= '0;
      late_parks  <= 0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (late_park_r[c] && (cycle >= unpark_at[c])) begin
          late_park_r[c] <= 1'b0;
        end
      end
      if (PARK_AFTER_DECISION && rob_alloc && ($countones(late_park_r) < 3)
          && !late_park_r[u_disp.issue_core_r] && ($urandom % 2 == 0)) begin
        late_park_r[u_disp.issue_core_r] <= 1'b1;
        unpark_at[u_disp.issue_core_r]   <= cycle + 40 + int'($urandom % 160);
        late_parks                       <= late_parks + 1;
      end
    end
  end

  always_comb begin
    core_park = late_park_r;
    if (PARK_CORE >= 0) begin
      core_park[PARK_CORE] = 1'b1;
    end
  end

  btn_disp #(
      .Z(Z),
      .BUILD(BUILD),
      .NUM_CORES(NUM_CORES),
      .SLOTS(SLOTS),
      .LBUF_SLOTS(LBUF_SLOTS),
      .ROB_DEPTH(ROB_DEPTH)
  ) u_disp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_head_valid(head_valid),
      .i_head_slot(head_slot),
      .i_head_desc(head_desc),
      .o_head_pop(head_pop),
      .o_lbuf_rd_en(),
      .o_lbuf_rd_slot(),
      .o_lbuf_rd_pair(),
      .i_lbuf_rd_data('0),
      .o_lbuf_free(lbuf_free),
      .o_lbuf_free_slot(lbuf_free_slot),
      .o_row_rd_en(),
      .o_row_rd_bank(),
      .o_row_rd_code(),
      .o_row_rd_group(),
      .i_row_rd_rows('0),
      .i_code_cfg(code_cfg),
      .i_rob_alloc_ready(rob_alloc_ready),
      .i_rob_alloc_tag(rob_alloc_tag),
      .o_rob_alloc(rob_alloc),
      .o_rob_alloc_info(rob_alloc_info),
      .i_rob_held(rob_held),
      .i_cfg(DISP_CFG_RESET),
      .o_core_wait(core_wait),
      .i_core_park(core_park),
      .i_stage_free(stage_free),
      .i_slot_free(slot_free),
      .i_slot_release(slot_release),
      .i_slot_release_stream(slot_release_stream),
      .i_next_stop(next_stop),
      .o_load_valid(load_valid),
      .o_load_beat(load_beat),
      .o_load_llr(load_llr),
      .o_load_rows(load_rows),
      .o_load_frame(load_frame),
      .o_core_loading(core_loading)
  );

  btn_gov u_gov (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg('{GOV_CFG_RESET, GOV_CFG_RESET}),
      .i_occupancy(occupancy),
      .i_core_wait(core_wait),
      .o_limit(limit)
  );

  // CORES, with one register stage on the load bus as in the top
  logic        [NUM_CORES-1:0] bus_valid_r;
  logic        [          1:0] bus_beat_r;
  core_frame_t                 bus_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_valid_r <= '0;
    end else begin
      bus_valid_r <= load_valid;
    end
    bus_beat_r  <= load_beat;
    bus_frame_r <= load_frame;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    btn_core_stub #(
        .Z(Z),
        .SLOTS(SLOTS),
        .ITER_BASE(ITER_BASE),
        .ITER_SPAN(ITER_SPAN)
    ) u_core (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load_valid(bus_valid_r[c]),
        .i_load_beat(bus_beat_r),
        .i_load_llr('0),
        .i_load_rows('0),
        .i_load_frame(bus_frame_r),
        .o_stage_free(stage_free[c]),
        .o_slot_free(slot_free[c]),
        .o_idle(core_idle[c]),
        .o_slot_release(slot_release[c]),
        .o_slot_release_stream(slot_release_stream[c]),
        .o_next_stop(next_stop[c]),
        .i_limit(limit),
        .o_done(core_done[c]),
        .i_unload_start(unload_start[c]),
        .o_unload_valid(unload_valid[c]),
        .o_unload_beat(unload_beat[c]),
        .o_unload_data(unload_data[c]),
        .o_unload_status(unload_status[c])
    );
  end

  // REORDER BUFFER
  logic                          out_tvalid;
  logic           [  BEAT_W-1:0] out_tdata;
  logic                          out_tlast;
  egress_status_t                out_tuser;
  harq_status_t                  out_harq;
  logic                          ref_dec;

  btn_rob #(
      .Z(Z),
      .BUILD(BUILD),
      .NUM_CORES(NUM_CORES),
      .DEPTH(ROB_DEPTH),
      .HARQ(HARQ)
  ) u_rob (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_alloc_ready(rob_alloc_ready),
      .o_alloc_tag(rob_alloc_tag),
      .i_alloc(rob_alloc),
      .i_alloc_info(rob_alloc_info),
      .i_done(core_done),
      .o_unload_start(unload_start),
      .i_unload_valid(unload_valid),
      .i_unload_beat(unload_beat),
      .i_unload_data(unload_data),
      .i_unload_status(unload_status),
      .o_ref_dec(ref_dec),
      .o_ref_bank(),
      .o_out_tvalid(out_tvalid),
      .i_out_tready(1'b1),
      .o_out_tdata(out_tdata),
      .o_out_tkeep(),
      .o_out_tlast(out_tlast),
      .o_out_tuser(out_tuser),
      .o_out_harq(out_harq),
      .o_occupancy(),
      .o_occupancy_peak(),
      .o_stream_occupancy(rob_held)
  );

  // CHECKS AND COUNTS
  int tag_entry                                 [1<<TAG_W];
  int seq_out                                   [NUM_STREAMS];
  int delivered;
  int cut;
  int iterations;
  int errors;
  int wait_cycles;
  int starts;
  int start_pairs;
  int loads;
  int releases;
  int parked_views;
  int lost_slot_cycles;
  logic [NUM_CORES-1:0] prev_start_r;
  logic [NUM_CORES-1:0] parked_view;

  // CORE_STS shows a core parked only when it is parked, idle and has no load
  // on its way, so no load beat may be on the bus to it then.
  assign parked_view = core_park & core_idle & ~core_loading;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered    <= 0;
      cut          <= 0;
      iterations   <= 0;
      errors       <= 0;
      wait_cycles  <= 0;
      starts       <= 0;
      start_pairs  <= 0;
      loads        <= 0;
      releases     <= 0;
      parked_views <= 0;
      lost_slot_cycles <= 0;
      prev_start_r <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        seq_out[s] = 0;
      end
    end else begin
      prev_start_r <= unload_start;
      if (rob_alloc) begin
        tag_entry[rob_alloc_tag] = int'(rob_alloc_info.entry);
      end
      if (|core_wait) begin
        wait_cycles <= wait_cycles + 1;
      end
      if (|unload_start) begin
        starts <= starts + 1;
        if (|prev_start_r) begin
          start_pairs <= start_pairs + 1;
        end
      end
      if ((|load_valid) && (load_beat == 2'd0)) begin
        loads <= loads + 1;
      end
      releases <= releases + $countones(slot_release);
      parked_views <= parked_views + $countones(parked_view);

      // Slots of unparked cores left free behind an empty stage while a frame waits
      if ((u_disp.head_valid_r != '0) || (queue[0].size() > 0) || (queue[1].size() > 0)) begin
        int lost;
        lost = 0;
        for (int c = 0; c < NUM_CORES; c++) begin
          if (!core_park[c] && stage_free[c]) begin
            lost += $countones(slot_free[c]);
          end
        end
        lost_slot_cycles <= lost_slot_cycles + lost;
      end
      if ((parked_view & (load_valid | bus_valid_r)) != '0) begin
        $error("core shown parked with a load beat on its way, %b", parked_view);
        errors <= errors + 1;
      end
      if (out_tvalid) begin
        logic [TAG_W-1:0] tag;
        tag = out_tdata[15:16-TAG_W];
        if (tag_entry[tag] != int'(out_tuser.entry)) begin
          $error("beat of ROB entry %0d carries MCS entry %0d, expected %0d", tag, out_tuser.entry,
                 tag_entry[tag]);
          errors <= errors + 1;
        end
        if (out_tuser.entry != ENTRY_W'(seq_out[out_tuser.stream])) begin
          $error("stream %0d delivered frame %0d, expected %0d", out_tuser.stream, out_tuser.entry,
                 ENTRY_W'(seq_out[out_tuser.stream]));
          errors <= errors + 1;
        end
        if (out_harq != harq_of(seq_out[out_tuser.stream])) begin
          $error("stream %0d frame %0d carries HARQ status %h, expected %h", out_tuser.stream,
                 seq_out[out_tuser.stream], out_harq, harq_of(seq_out[out_tuser.stream]));
          errors <= errors + 1;
        end
        if (out_tlast) begin
          seq_out[out_tuser.stream] = seq_out[out_tuser.stream] + 1;
          delivered <= delivered + 1;
          iterations <= iterations + int'(out_tuser.iterations);
          if (out_tuser.gov_cut) begin
            cut <= cut + 1;
          end
        end
      end
    end
  end

  // RUN
  initial begin
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    while ((delivered < FRAMES) && (cycle < TIMEOUT)) begin
      @(posedge i_clk);
    end
    repeat (20) @(posedge i_clk);
    $display("frames %0d delivered %0d (stream 0 %0d, stream 1 %0d) in %0d cycles", FRAMES,
             delivered, seq_out[0], seq_out[1], cycle);
    $display("ingress stall cycles after the first frame %0d", stall_cycles);
    $display("governor cuts %0d (%0.2f%%), mean iterations %0.3f", cut,
             100.0 * cut / ((delivered > 0) ? delivered : 1),
             real'(iterations) / ((delivered > 0) ? delivered : 1));
    $display("governor wait cycles %0d, unload starts %0d, in consecutive cycles %0d",
             wait_cycles, starts, start_pairs);
    $display("loads %0d, slot releases %0d", loads, releases);
    $display("parks in the cycle after a decision %0d, core-cycles shown parked %0d", late_parks,
             parked_views);
    $display("slot-cycles free behind an empty stage while a frame waits %0d (%0.2f a frame)",
             lost_slot_cycles, real'(lost_slot_cycles) / FRAMES);
    if (delivered != FRAMES) begin
      $error("%0d of %0d frames delivered", delivered, FRAMES);
      errors = errors + 1;
    end
    if ((loads != FRAMES) || (releases != FRAMES)) begin
      $error("loads %0d and releases %0d differ from the frame count", loads, releases);
      errors = errors + 1;
    end
    if (core_idle != ~'0 || core_loading != '0) begin
      $error("cores not idle at the end");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
