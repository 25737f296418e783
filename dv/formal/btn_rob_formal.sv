// Reorder buffer with a free dispatcher and abstract cores, for the order and release proofs.
module btn_rob_formal
  import btn_pkg::*;
#(
    parameter int BUILD = BUILD_RX2,
    parameter int Z = 4,
    parameter int NUM_CORES = 2,
    parameter int DEPTH = 4,
    parameter bit HARQ = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE DISPATCHER
    input logic                      i_alloc_req,
    input logic                      i_alloc_stream,
    input logic                      i_alloc_bank,
    input logic                      i_alloc_len_err,
    input logic         [FLIP_W-1:0] i_alloc_bits,
    input harq_status_t              i_alloc_harq,

    // FREE CORES
    input logic         [NUM_CORES-1:0]                      i_done,
    input logic         [NUM_CORES-1:0][          TAG_W-1:0] i_pick,
    input logic         [NUM_CORES-1:0][COLS_PER_BEAT*Z-1:0] i_unload_data,
    input core_status_t [NUM_CORES-1:0]                      i_unload_status,

    // FREE SINK
    input logic i_out_tready
);

  localparam int BEAT_W = COLS_PER_BEAT * Z;
  localparam int SEQ_W = ENTRY_W;  // sequence numbers ride in the MCS entry field
  localparam int FIRST_BEAT_DELAY = UNLOAD_LATENCY;
  localparam int OCC_W = $clog2(DEPTH + 1);

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // DEVICE UNDER PROOF
  logic                                        alloc_ready;
  logic           [      TAG_W-1:0]            alloc_tag;
  logic                                        alloc;
  rob_alloc_t                                  alloc_info;
  logic           [  NUM_CORES-1:0]            unload_start;
  logic           [  NUM_CORES-1:0]            unload_valid;
  logic           [  NUM_CORES-1:0][      1:0] unload_beat;
  core_status_t   [  NUM_CORES-1:0]            unload_status;
  logic                                        ref_dec;
  logic                                        ref_bank;
  logic                                        out_tvalid;
  logic           [     BEAT_W-1:0]            out_tdata;
  logic           [   BEAT_W/8-1:0]            out_tkeep;
  logic                                        out_tlast;
  egress_status_t                              out_tuser;
  harq_status_t                                out_harq;
  logic           [      OCC_W-1:0]            occupancy;
  logic           [NUM_STREAMS-1:0][OCC_W-1:0] stream_occupancy;

  btn_rob #(
      .Z(Z),
      .BUILD(BUILD),
      .NUM_CORES(NUM_CORES),
      .DEPTH(DEPTH),
      .HARQ(HARQ)
  ) u_rob (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_alloc_ready(alloc_ready),
      .o_alloc_tag(alloc_tag),
      .i_alloc(alloc),
      .i_alloc_info(alloc_info),
      .i_done(i_done),
      .o_unload_start(unload_start),
      .i_unload_valid(unload_valid),
      .i_unload_beat(unload_beat),
      .i_unload_data(i_unload_data),
      .i_unload_status(unload_status),
      .o_ref_dec(ref_dec),
      .o_ref_bank(ref_bank),
      .o_out_tvalid(out_tvalid),
      .i_out_tready(i_out_tready),
      .o_out_tdata(out_tdata),
      .o_out_tkeep(out_tkeep),
      .o_out_tlast(out_tlast),
      .o_out_tuser(out_tuser),
      .o_out_harq(out_harq),
      .o_occupancy(occupancy),
      .o_occupancy_peak(),
      .o_stream_occupancy(stream_occupancy)
  );

  // DISPATCHER
  // Each stream numbers its frames in allocation order, and the number is
  // sent in the MCS entry field, which the ROB copies to TUSER.
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] seq_in_r;
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] seq_out_r;
  logic                              alloc_stream;

  assign alloc_stream = (BUILD == BUILD_RX2) ? i_alloc_stream : 1'b0;
  assign alloc = i_alloc_req && alloc_ready;

  always_comb begin
    alloc_info          = '0;
    alloc_info.stream   = alloc_stream;
    alloc_info.entry    = seq_in_r[alloc_stream];
    alloc_info.bank     = i_alloc_bank;
    alloc_info.len_err  = i_alloc_len_err;
    alloc_info.out_bits = i_alloc_bits;
    alloc_info.harq     = i_alloc_harq;
  end

  always_comb begin
    assume ((i_alloc_bits != '0) && (32'(i_alloc_bits) <= UNLOAD_BEATS * BEAT_W));
  end

  // FRAMES HANDED TO THE CORES
  logic [    DEPTH-1:0]            pending_r;  // allocated, no unload started
  logic [    DEPTH-1:0]            bank_r;

  // CORES
  // A started core returns one pending frame of the environment's choice, as
  // three beats from exactly the third cycle after the start.
  logic [NUM_CORES-1:0][      2:0] unload_step_r;
  logic [NUM_CORES-1:0][TAG_W-1:0] unload_tag_r;
  logic [    DEPTH-1:0]            picked;

  always_comb begin
    picked = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (unload_start[c]) begin
        assume (32'(i_pick[c]) < DEPTH);
        assume (pending_r[i_pick[c][$clog2(DEPTH)-1:0]]);
        picked[i_pick[c][$clog2(DEPTH)-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unload_step_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (unload_start[c]) begin
          unload_step_r[c] <= 3'd1;
          unload_tag_r[c]  <= i_pick[c];
        end else if (unload_step_r[c] == 3'(FIRST_BEAT_DELAY + UNLOAD_BEATS - 1)) begin
          unload_step_r[c] <= '0;
        end else if (unload_step_r[c] != '0) begin
          unload_step_r[c] <= unload_step_r[c] + 3'd1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      unload_valid[c]      = unload_step_r[c] >= 3'(FIRST_BEAT_DELAY);
      unload_beat[c]       = 2'(unload_step_r[c] - 3'(FIRST_BEAT_DELAY));
      unload_status[c]     = i_unload_status[c];
      unload_status[c].tag = unload_tag_r[c];
    end
  end

  // RECORD OF FRAMES
  logic complete;
  logic [TAG_W-1:0] complete_tag;
  logic release_due_r;
  logic release_bank_r;

  always_comb begin
    complete = 1'b0;
    complete_tag = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (unload_valid[c] && (unload_beat[c] == 2'(UNLOAD_BEATS - 1))) begin
        complete = 1'b1;
        complete_tag = unload_tag_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_in_r      <= '0;
      seq_out_r     <= '0;
      pending_r     <= '0;
      release_due_r <= 1'b0;
    end else begin
      pending_r <= pending_r & ~picked;
      if (alloc) begin
        seq_in_r[alloc_stream] <= seq_in_r[alloc_stream] + 1'b1;
        pending_r[alloc_tag[$clog2(DEPTH)-1:0]] <= 1'b1;
        bank_r[alloc_tag[$clog2(DEPTH)-1:0]] <= i_alloc_bank;
      end
      if (out_tvalid && i_out_tready && out_tlast) begin
        seq_out_r[out_tuser.stream] <= seq_out_r[out_tuser.stream] + 1'b1;
      end
      release_due_r  <= complete;
      release_bank_r <= bank_r[complete_tag[$clog2(DEPTH)-1:0]];
    end
  end

  // PROPERTIES
  localparam int AGES = FIRST_BEAT_DELAY + UNLOAD_BEATS;
  localparam int CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;

  logic [       SEQ_W-1:0]                out_waiting;
  logic [UNLOAD_BEATS-1:0][NUM_CORES-1:0] ram_beats;

  always_comb begin
    for (int b = 0; b < UNLOAD_BEATS; b++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        ram_beats[b][c] = unload_valid[c] && (unload_beat[c] == 2'(b));
      end
    end
  end

  assign out_waiting = seq_in_r[out_tuser.stream] - seq_out_r[out_tuser.stream];

  always_comb begin
    if (i_rst_n) begin
      if (alloc) begin
        assert (32'(alloc_tag) < DEPTH);
      end

      // egress order, nothing lost or duplicated
      if (out_tvalid) begin
        assert ((BUILD == BUILD_RX2) || !out_tuser.stream);
        assert (out_waiting != '0);
        assert (out_tuser.entry == seq_out_r[out_tuser.stream]);
      end

      // reference release with the allocation bank
      assert (ref_dec == release_due_r);
      if (release_due_r) begin
        assert (ref_bank == release_bank_r);
      end
    end
  end

  // GHOST RECORD PER ENTRY
  localparam int IDX_W = $clog2(DEPTH);

  logic [      DEPTH-1:0]            ghost_use_r;
  logic [      DEPTH-1:0]            ghost_done_r;
  logic [      DEPTH-1:0]            ghost_chosen_r;
  logic [      DEPTH-1:0]            ghost_stream_r;
  logic [      DEPTH-1:0][SEQ_W-1:0] ghost_seq_r;
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] seq_chosen_r;
  logic [      IDX_W-1:0]            alloc_index;
  logic [      IDX_W-1:0]            complete_index;
  logic [      IDX_W-1:0]            pick_index;
  logic [      IDX_W-1:0]            free_index;
  logic                              load;
  logic                              swap;
  logic                              entry_free;
  logic [      IDX_W-1:0]            cur_index;

  assign alloc_index    = alloc_tag[IDX_W-1:0];
  assign complete_index = complete_tag[IDX_W-1:0];
  assign pick_index     = u_rob.pick_entry[IDX_W-1:0];
  assign free_index     = u_rob.entry_free_id[IDX_W-1:0];
  assign load           = u_rob.load;
  assign swap           = u_rob.swap;
  assign cur_index      = u_rob.cur_entry_r;
  assign entry_free     = u_rob.entry_free;

  harq_status_t [DEPTH-1:0] ghost_harq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ghost_use_r  <= '0;
      seq_chosen_r <= '0;
    end else begin
      if (alloc) begin
        ghost_use_r[alloc_index]    <= 1'b1;
        ghost_done_r[alloc_index]   <= 1'b0;
        ghost_chosen_r[alloc_index] <= 1'b0;
        ghost_stream_r[alloc_index] <= alloc_stream;
        ghost_seq_r[alloc_index]    <= seq_in_r[alloc_stream];
        ghost_harq_r[alloc_index]   <= i_alloc_harq;
      end
      if (complete) begin
        ghost_done_r[complete_index] <= 1'b1;
      end
      if (load) begin
        ghost_chosen_r[pick_index] <= 1'b1;
        seq_chosen_r[u_rob.pick]   <= seq_chosen_r[u_rob.pick] + 1'b1;
      end
      if (swap) begin
        ghost_chosen_r[cur_index]      <= 1'b0;
        seq_chosen_r[u_rob.last_out_r] <= seq_chosen_r[u_rob.last_out_r] - 1'b1;
      end
      if (entry_free) begin
        ghost_use_r[free_index] <= 1'b0;
      end
    end
  end

  // INDUCTION INVARIANTS
  logic                   fresh;  // chosen frame with no beat read, which may still go back
  logic [NUM_STREAMS-1:0] tail_live;

  assign fresh = u_rob.cur_valid_r && u_rob.cur_fresh_r;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      tail_live[s] = (u_rob.list_count_r[s] != '0) || (fresh && (u_rob.last_out_r == 1'(s)));
    end
  end

  logic [DEPTH:0] use_count;
  logic [IDX_W-1:0] free_slot;

  logic [NUM_STREAMS-1:0][DEPTH:0] stream_count;

  always_comb begin
    use_count = '0;
    stream_count = '0;
    for (int e = 0; e < DEPTH; e++) begin
      use_count = use_count + (DEPTH + 1)'(ghost_use_r[e]);
      stream_count[ghost_stream_r[e]] = stream_count[ghost_stream_r[e]]
                                      + (DEPTH + 1)'(ghost_use_r[e]);
    end
  end

  // frames on their way out, from the read sequence to the egress word
  localparam int STAGES = 4;
  logic           [STAGES-1:0]            stage_valid;
  logic           [STAGES-1:0][IDX_W-1:0] stage_entry;
  egress_status_t [STAGES-1:0]            stage_user;
  localparam int ENTRY_LSB = IDX_W;  // above the buffer number
  localparam int USER_LSB = 2 * IDX_W;

  logic [STAGES-1:0] stage_last;

  always_comb begin
    stage_last[0]  = 1'b1;
    stage_last[1]  = u_rob.side_last_r;
    stage_last[2]  = u_rob.u_out.skid_data_r[USER_LSB+TUSER_OUT_W];
    stage_last[3]  = u_rob.u_out.head_data_r[USER_LSB+TUSER_OUT_W];
    stage_valid[0] = u_rob.cur_valid_r;
    stage_entry[0] = u_rob.cur_entry_r;
    stage_user[0]  = u_rob.cur_user_r;
    stage_valid[1] = u_rob.side_valid_r;
    stage_entry[1] = u_rob.side_entry_r;
    stage_user[1]  = u_rob.side_user_r;
    stage_valid[2] = u_rob.u_out.skid_valid_r;
    stage_entry[2] = u_rob.u_out.skid_data_r[ENTRY_LSB+:IDX_W];
    stage_user[2]  = u_rob.u_out.skid_data_r[USER_LSB+:TUSER_OUT_W];
    stage_valid[3] = u_rob.u_out.head_valid_r;
    stage_entry[3] = u_rob.u_out.head_data_r[ENTRY_LSB+:IDX_W];
    stage_user[3]  = u_rob.u_out.head_data_r[USER_LSB+:TUSER_OUT_W];
  end

  always_comb begin
    if (i_rst_n) begin
      // free list holds exactly the entries not in use
      assert (32'(u_rob.u_entry_free.count_r) + 32'(use_count) == DEPTH);
      assert (32'(u_rob.u_entry_free.rd_ptr_r) < DEPTH);
      assert (32'(u_rob.u_entry_free.wr_ptr_r)
              == (32'(u_rob.u_entry_free.rd_ptr_r) + 32'(u_rob.u_entry_free.count_r)) % DEPTH);
      for (int i = 0; i < DEPTH; i++) begin
        for (int j = 0; j < DEPTH; j++) begin
          if ((i < 32'(u_rob.u_entry_free.count_r)) && (j < 32'(u_rob.u_entry_free.count_r))) begin
            assert (32'(u_rob.u_entry_free.list_r[(32'(u_rob.u_entry_free.rd_ptr_r) + i) % DEPTH]) < DEPTH);
            assert (!ghost_use_r[u_rob.u_entry_free.list_r[(32'(u_rob.u_entry_free.rd_ptr_r) + i) % DEPTH][IDX_W-1:0]]);
            if (i != j) begin
              assert (u_rob.u_entry_free.list_r[(32'(u_rob.u_entry_free.rd_ptr_r) + i) % DEPTH]
                      != u_rob.u_entry_free.list_r[(32'(u_rob.u_entry_free.rd_ptr_r) + j) % DEPTH]);
            end
          end
        end
      end

      // entry fields against the ghost record
      for (int e = 0; e < DEPTH; e++) begin
        if (ghost_use_r[e]) begin
          assert ((BUILD == BUILD_RX2) || !ghost_stream_r[e]);
          assert (u_rob.info_stream_r[e] == ghost_stream_r[e]);
          assert (u_rob.info_mcs_r[e] == ghost_seq_r[e]);
          assert (u_rob.info_bank_r[e] == bank_r[e]);
          assert (u_rob.done_r[e] == ghost_done_r[e]);
          assert (ghost_seq_r[e] - seq_out_r[ghost_stream_r[e]]
                  < seq_in_r[ghost_stream_r[e]] - seq_out_r[ghost_stream_r[e]]);
          assert (ghost_chosen_r[e] == (ghost_seq_r[e] - seq_out_r[ghost_stream_r[e]]
                  < seq_chosen_r[ghost_stream_r[e]] - seq_out_r[ghost_stream_r[e]]));
          if (pending_r[e]) begin
            assert (!ghost_done_r[e]);
          end
          if (ghost_chosen_r[e]) begin
            assert (ghost_done_r[e]);
          end
        end else begin
          assert (!pending_r[e]);
        end
        for (int f = 0; f < DEPTH; f++) begin
          if ((e != f) && ghost_use_r[e] && ghost_use_r[f] && (ghost_stream_r[e] == ghost_stream_r[f])) begin
            assert (ghost_seq_r[e] != ghost_seq_r[f]);
          end
        end
      end
      // occupancy outputs count the entries in use
      assert (32'(occupancy) == 32'(use_count));
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (32'(stream_occupancy[s]) == 32'(stream_count[s]));
      end

      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (seq_in_r[s] - seq_out_r[s] == SEQ_W'(stream_count[s]));
        assert (seq_chosen_r[s] - seq_out_r[s] <= seq_in_r[s] - seq_out_r[s]);
      end

      // stream lists
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (SEQ_W'(u_rob.list_count_r[s]) == SEQ_W'(seq_in_r[s] - seq_chosen_r[s]));
        if (u_rob.list_count_r[s] != '0) begin
          assert (32'(u_rob.list_head_r[s]) < DEPTH);
          assert (ghost_use_r[u_rob.list_head_r[s][IDX_W-1:0]]);
          assert (ghost_stream_r[u_rob.list_head_r[s][IDX_W-1:0]] == 1'(s));
          assert (ghost_seq_r[u_rob.list_head_r[s][IDX_W-1:0]] == seq_chosen_r[s]);
        end
        if (tail_live[s]) begin
          assert (32'(u_rob.list_tail_r[s]) < DEPTH);
          assert (ghost_use_r[u_rob.list_tail_r[s][IDX_W-1:0]]);
          assert (ghost_stream_r[u_rob.list_tail_r[s][IDX_W-1:0]] == 1'(s));
          assert (ghost_seq_r[u_rob.list_tail_r[s][IDX_W-1:0]] == seq_in_r[s] - 1'b1);
        end
      end
      for (int e = 0; e < DEPTH; e++) begin
        if (ghost_use_r[e] && (!ghost_chosen_r[e] || (fresh && (cur_index == IDX_W'(e))))
            && (ghost_seq_r[e] != seq_in_r[ghost_stream_r[e]] - 1'b1)) begin
          assert (32'(u_rob.next_r[e]) < DEPTH);
          assert (ghost_use_r[u_rob.next_r[e][IDX_W-1:0]]);
          assert (ghost_stream_r[u_rob.next_r[e][IDX_W-1:0]] == ghost_stream_r[e]);
          assert (ghost_seq_r[u_rob.next_r[e][IDX_W-1:0]] == ghost_seq_r[e] + 1'b1);
        end
      end

      for (int k = 0; k < STAGES; k++) begin
        if (stage_valid[k]) begin
          assert (32'(stage_entry[k]) < DEPTH);
          assert (ghost_use_r[stage_entry[k][IDX_W-1:0]]);
          assert (ghost_chosen_r[stage_entry[k][IDX_W-1:0]]);
          assert (stage_user[k].stream == ghost_stream_r[stage_entry[k][IDX_W-1:0]]);
          assert (stage_user[k].entry == ghost_seq_r[stage_entry[k][IDX_W-1:0]]);
        end
      end

      // words on their way out keep frame order per stream
      for (int k = 0; k < STAGES; k++) begin
        if (stage_valid[k]) begin
          logic older_seen;
          logic next_seen;
          older_seen = 1'b0;
          for (int j = STAGES - 1; j > k; j--) begin
            if (stage_valid[j] && (stage_user[j].stream == stage_user[k].stream)) begin
              older_seen = 1'b1;
            end
          end
          if (!older_seen) begin
            assert (stage_user[k].entry == seq_out_r[stage_user[k].stream]);
          end
          next_seen = 1'b0;
          for (int j = k - 1; j >= 0; j--) begin
            if (stage_valid[j] && !next_seen) begin
              next_seen = 1'b1;
              if (!stage_last[k]) begin
                assert (stage_entry[j] == stage_entry[k]);
              end else if (stage_user[j].stream == stage_user[k].stream) begin
                assert (stage_user[j].entry == stage_user[k].entry + 1'b1);
              end
            end
          end
          if (!stage_last[k]) begin
            assert (next_seen);
          end
          for (int j = k - 1; j >= 0; j--) begin
            if (stage_valid[j] && stage_last[k]) begin
              assert (stage_entry[j] != stage_entry[k]);
            end
          end
        end
      end
      for (int e = 0; e < DEPTH; e++) begin
        if (ghost_use_r[e] && ghost_chosen_r[e]) begin
          logic seen;
          seen = 1'b0;
          for (int k = 0; k < STAGES; k++) begin
            seen |= stage_valid[k] && (stage_entry[k][IDX_W-1:0] == IDX_W'(e));
          end
          assert (seen);
        end
      end
      if (u_rob.cur_valid_r) begin
        assert (u_rob.cur_beat_r <= u_rob.cur_last_beat_r);
        assert (u_rob.last_out_r == stage_user[0].stream);
      end
      if (fresh) begin
        assert (u_rob.cur_beat_r == '0);
        assert (ghost_seq_r[cur_index] == seq_chosen_r[stage_user[0].stream] - 1'b1);
        for (int k = 1; k < STAGES; k++) begin
          if (stage_valid[k]) begin
            assert (stage_entry[k] != cur_index);
          end
        end
      end

      // one start a cycle, and no two beats on one result RAM
      assert ((unload_start & (unload_start - 1'b1)) == '0);
      for (int b = 0; b < UNLOAD_BEATS; b++) begin
        assert ((ram_beats[b] & (ram_beats[b] - 1'b1)) == '0);
      end

      // the schedule of starts matches the cores' beat counters
      for (int k = 0; k < AGES; k++) begin
        logic due;
        due = 1'b0;
        for (int c = 0; c < NUM_CORES; c++) begin
          if ((k == 0) ? unload_start[c] : (unload_step_r[c] == 3'(k))) begin
            due = 1'b1;
            assert (u_rob.u_unload.sched_core_r[k] == CORE_W'(c));
          end
        end
        assert (u_rob.u_unload.sched_valid_r[k] == due);
      end

      // cores unloading
      for (int c = 0; c < NUM_CORES; c++) begin
        assert (u_rob.u_unload.busy_r[c] == (unload_start[c] || (unload_step_r[c] != '0)));
        if (unload_start[c]) begin
          assert (unload_step_r[c] == '0);
        end
        if (unload_step_r[c] != '0) begin
          assert (32'(unload_tag_r[c]) < DEPTH);
          assert (ghost_use_r[unload_tag_r[c][IDX_W-1:0]]);
          assert (!ghost_done_r[unload_tag_r[c][IDX_W-1:0]]);
          assert (!pending_r[unload_tag_r[c][IDX_W-1:0]]);
          for (int d = 0; d < NUM_CORES; d++) begin
            if ((d != c) && (unload_step_r[d] != '0)) begin
              assert (unload_tag_r[c] != unload_tag_r[d]);
              assert (unload_step_r[c] != unload_step_r[d]);
            end
          end
        end
      end
    end
  end

  // HARQ STATUS
  // Every egress beat carries the status given at its frame's allocation, and
  // 0 without HARQ. The status sits above the egress word in the buffer.
  localparam int HARQ_LSB = USER_LSB + TUSER_OUT_W + 1 + BEAT_W / 8 + BEAT_W;

  if (HARQ) begin : g_harq
    always_comb begin
      if (i_rst_n) begin
        if (out_tvalid) begin
          assert (out_harq == ghost_harq_r[stage_entry[3]]);
        end
        for (int e = 0; e < DEPTH; e++) begin
          if (ghost_use_r[e]) begin
            assert (u_rob.g_harq.info_harq_r[e] == ghost_harq_r[e]);
          end
        end
        if (stage_valid[0]) begin
          assert (u_rob.g_harq.cur_harq_r == ghost_harq_r[stage_entry[0]]);
        end
        if (stage_valid[1]) begin
          assert (u_rob.g_harq.side_harq_r == ghost_harq_r[stage_entry[1]]);
        end
        if (stage_valid[2]) begin
          assert (u_rob.u_out.skid_data_r[HARQ_LSB+:HARQ_STATUS_W] == ghost_harq_r[stage_entry[2]]);
        end
        if (stage_valid[3]) begin
          assert (u_rob.u_out.head_data_r[HARQ_LSB+:HARQ_STATUS_W] == ghost_harq_r[stage_entry[3]]);
        end
      end
    end
  end else begin : g_no_harq
    always_comb begin
      if (i_rst_n) begin
        assert (out_harq == '0);
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (swap);
      cover (entry_free && (out_tuser.stream == 1'b1));
      cover (entry_free && (seq_out_r[0] == SEQ_W'(2)));
      cover ((unload_start != '0) && (u_rob.u_unload.sched_valid_r[1]));
    end
  end
`endif

endmodule
