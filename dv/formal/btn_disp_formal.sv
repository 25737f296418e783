// Dispatcher between free arrival FIFO heads, a free ROB and free cores, for the order, bank and stage proofs.
module btn_disp_formal
  import btn_pkg::*;
#(
    parameter int BUILD = BUILD_RX2,
    parameter int Z = 4,
    parameter int NUM_CORES = 2,
    parameter int SLOTS = 2,
    parameter int LBUF_SLOTS = 16,
    parameter int ROB_DEPTH = 4,
    localparam int ROB_OCC_W = $clog2(ROB_DEPTH + 1),
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE ARRIVAL FIFO HEADS
    input logic        [NUM_STREAMS-1:0]                  i_head_valid,
    input logic        [NUM_STREAMS-1:0][LBUF_SLOT_W-1:0] i_head_slot,
    input frame_desc_t [NUM_STREAMS-1:0]                  i_head_desc,

    // FREE CODE TABLE, ROB, POLICY AND CORES
    input code_cfg_t [  NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,
    input logic                                       i_rob_alloc_ready,
    input logic      [      TAG_W-1:0]                i_rob_alloc_tag,
    input logic      [NUM_STREAMS-1:0][ROB_OCC_W-1:0] i_rob_held,
    input disp_cfg_t                                  i_cfg,
    input logic      [  NUM_CORES-1:0]                i_core_park,
    input logic      [  NUM_CORES-1:0]                i_stage_free,
    input logic      [  NUM_CORES-1:0][    SLOTS-1:0] i_slot_free,
    input logic      [  NUM_CORES-1:0]                i_slot_release,
    input logic      [  NUM_CORES-1:0]                i_slot_release_stream,
    input logic      [  NUM_CORES-1:0][   STOP_W-1:0] i_next_stop
);

  localparam int SEQ_W = ENTRY_W;
  localparam int TRACK = 5;  // decision to last load beat

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // ARRIVAL FIFO HEADS
  // A head holds until it is popped. Each stream numbers its frames in FIFO
  // order through the MCS entry field.
  logic        [NUM_STREAMS-1:0]                  head_valid;
  frame_desc_t [NUM_STREAMS-1:0]                  head_desc;
  logic        [NUM_STREAMS-1:0]                  head_pop;
  logic        [NUM_STREAMS-1:0]                  hold_r;
  frame_desc_t [NUM_STREAMS-1:0]                  hold_desc_r;
  logic        [NUM_STREAMS-1:0][LBUF_SLOT_W-1:0] hold_slot_r;
  logic        [NUM_STREAMS-1:0][      SEQ_W-1:0] seq_pop_r;
  logic        [NUM_STREAMS-1:0][      SEQ_W-1:0] seq_alloc_r;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      head_valid[s]       = i_head_valid[s] && ((BUILD == BUILD_RX2) || (s == 0));
      head_desc[s]        = i_head_desc[s];
      head_desc[s].stream = 1'(s);
      head_desc[s].entry  = seq_pop_r[s];
      if (i_rst_n && hold_r[s]) begin
        assume (head_valid[s]);
        assume (head_desc[s] == hold_desc_r[s]);
        assume (i_head_slot[s] == hold_slot_r[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      hold_r <= head_valid & ~head_pop;
    end
    hold_desc_r <= head_desc;
    hold_slot_r <= i_head_slot;
  end

  // CODE SETTINGS
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 0; n < MAX_CODES; n++) begin
        assume (i_code_cfg[b][n].valid);
        assume ((i_code_cfg[b][n].rows >= ROWS_W'(MIN_ROWS))
                && (i_code_cfg[b][n].rows <= ROWS_W'(MAX_ROWS)));
      end
    end
  end

  // DEVICE UNDER PROOF
  logic                          rob_alloc;
  rob_alloc_t                    rob_alloc_info;
  logic                          row_rd_en;
  logic                          row_rd_bank;
  logic        [     CODE_W-1:0] row_rd_code;
  logic        [  NUM_CORES-1:0] load_valid;
  logic        [            1:0] load_beat;
  core_frame_t                   load_frame;
  logic        [NUM_STREAMS-1:0] core_wait;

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
      .i_head_slot(i_head_slot),
      .i_head_desc(head_desc),
      .o_head_pop(head_pop),
      .o_lbuf_rd_en(),
      .o_lbuf_rd_slot(),
      .o_lbuf_rd_pair(),
      .i_lbuf_rd_data('0),
      .o_lbuf_free(),
      .o_lbuf_free_slot(),
      .o_row_rd_en(row_rd_en),
      .o_row_rd_bank(row_rd_bank),
      .o_row_rd_code(row_rd_code),
      .o_row_rd_group(),
      .i_row_rd_rows('0),
      .i_code_cfg(i_code_cfg),
      .i_rob_alloc_ready(i_rob_alloc_ready),
      .i_rob_alloc_tag(i_rob_alloc_tag),
      .o_rob_alloc(rob_alloc),
      .o_rob_alloc_info(rob_alloc_info),
      .i_rob_held(i_rob_held),
      .i_cfg(i_cfg),
      .o_core_wait(core_wait),
      .i_core_park(i_core_park),
      .i_stage_free(i_stage_free),
      .i_slot_free(i_slot_free),
      .i_slot_release(i_slot_release),
      .i_slot_release_stream(i_slot_release_stream),
      .i_next_stop(i_next_stop),
      .o_load_valid(load_valid),
      .o_load_beat(load_beat),
      .o_load_llr(),
      .o_load_rows(),
      .o_load_frame(load_frame),
      .o_core_loading()
  );

  // ROB READY
  // Only the dispatcher takes ROB entries, so a ready ROB stays ready until
  // the next allocation.
  logic rob_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rob_ready_r <= 1'b0;
    end else begin
      rob_ready_r <= i_rob_alloc_ready && !rob_alloc;
    end
  end

  always_comb begin
    if (i_rst_n && rob_ready_r) begin
      assume (i_rob_alloc_ready);
    end
  end

  // LOAD STAGES
  // A core's stage flag falls in the cycle of a first load beat or the cycle
  // after, and never otherwise. It may rise at any time.
  logic [NUM_CORES-1:0] first_beat;
  logic [NUM_CORES-1:0] first_beat_r;
  logic [NUM_CORES-1:0] stage_free_r;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      first_beat[c] = load_valid[c] && (load_beat == 2'd0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_beat_r <= '0;
      stage_free_r <= '0;
    end else begin
      first_beat_r <= first_beat;
      stage_free_r <= i_stage_free;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (first_beat_r[c]) begin
          assume (!i_stage_free[c]);
        end
        if (stage_free_r[c] && !i_stage_free[c]) begin
          assume (first_beat[c] || first_beat_r[c]);
        end
      end
    end
  end

  // LOADS IN FLIGHT
  // A load is in flight to its core from the decision to the cycle after its
  // first beat.
  logic                   decide;
  logic [  NUM_CORES-1:0] flight_r;
  logic [NUM_STREAMS-1:0] no_room_r;
  logic                   load_any_r;

  assign decide = u_disp.decide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r   <= '0;
      no_room_r  <= '0;
      load_any_r <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (decide && (32'(u_disp.cand_core_r) == c)) begin
          flight_r[c] <= 1'b1;
        end else if (first_beat_r[c]) begin
          flight_r[c] <= 1'b0;
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        no_room_r[s] <= 1'b1;
        for (int c = 0; c < NUM_CORES; c++) begin
          if (!i_core_park[c] && (i_stage_free[c] || (i_slot_free[c] != '0))
              && u_disp.allow_core_r[s]) begin
            no_room_r[s] <= 1'b0;
          end
        end
      end
      load_any_r <= decide || (flight_r != '0) || (load_valid != '0);
    end
  end

  // RECORD OF POPPED AND DECIDED FRAMES
  // The dispatcher stages one frame, so one record per stream covers it.
  logic [NUM_STREAMS-1:0]             staged_r;
  logic [NUM_STREAMS-1:0]             staged_bank_r;
  logic [NUM_STREAMS-1:0][CODE_W-1:0] staged_code_r;
  logic [      TRACK-1:0]             decided_r;  // bit k: decided k + 1 cycles ago
  logic [      TRACK-1:0]             decided_bank_r;
  logic [      TRACK-1:0][CODE_W-1:0] decided_code_r;
  logic [      TRACK-1:0][ TAG_W-1:0] decided_tag_r;
  logic                               alloc_stream;

  assign alloc_stream = rob_alloc_info.stream;

  harq_status_t [NUM_STREAMS-1:0] staged_harq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_pop_r   <= '0;
      seq_alloc_r <= '0;
      staged_r    <= '0;
      decided_r   <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (head_pop[s]) begin
          seq_pop_r[s]     <= seq_pop_r[s] + 1'b1;
          staged_r[s]      <= 1'b1;
          staged_bank_r[s] <= head_desc[s].bank;
          staged_harq_r[s] <= head_desc[s].harq;
          staged_code_r[s] <= head_desc[s].code;
        end else if (rob_alloc && (alloc_stream == 1'(s))) begin
          staged_r[s] <= 1'b0;
        end
      end
      if (rob_alloc) begin
        seq_alloc_r[alloc_stream] <= seq_alloc_r[alloc_stream] + 1'b1;
      end
      decided_r <= {decided_r[TRACK-2:0], rob_alloc};
    end
    decided_bank_r <= {decided_bank_r[TRACK-2:0], rob_alloc_info.bank};
    decided_code_r <= {decided_code_r[TRACK-2:0], staged_code_r[alloc_stream]};
    decided_tag_r  <= {decided_tag_r[TRACK-2:0], i_rob_alloc_tag};
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
      // allocation in FIFO order per stream, nothing lost or duplicated
      if (rob_alloc) begin
        assert (i_rob_alloc_ready);
        assert ((BUILD == BUILD_RX2) || !alloc_stream);
        assert (staged_r[alloc_stream]);
        assert (rob_alloc_info.entry == seq_alloc_r[alloc_stream]);
        assert (rob_alloc_info.bank == staged_bank_r[alloc_stream]);
        assert (rob_alloc_info.harq == staged_harq_r[alloc_stream]);
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (seq_pop_r[s] - seq_alloc_r[s] == SEQ_W'(staged_r[s]));
      end

      // a decision goes to an unparked core with a free stage and no load in flight
      if (decide) begin
        assert (!i_core_park[u_disp.cand_core_r]);
        assert (i_stage_free[u_disp.cand_core_r]);
        assert (!flight_r[u_disp.cand_core_r]);
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        if (first_beat[c]) begin
          assert (stage_free_r[c]);
          assert (flight_r[c]);
        end
      end

      // the governor wait only with a staged frame, no load on its way and no
      // room in any unparked core that the stream may load
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (core_wait[s]) begin
          assert (staged_r[s]);
          assert (no_room_r[s]);
          assert (!load_any_r);
        end
      end

      // row reads of the frame's own bank and code in the three cycles after the decision
      assert (row_rd_en == |decided_r[2:0]);
      for (int k = 0; k < 3; k++) begin
        if (decided_r[k]) begin
          assert (row_rd_bank == decided_bank_r[k]);
          assert (row_rd_code == decided_code_r[k]);
        end
      end

      // load beats carry the ROB entry of the decision
      assert ((|load_valid) == |decided_r[4:2]);
      for (int k = 2; k < TRACK; k++) begin
        if (decided_r[k]) begin
          assert (load_beat == 2'(k - 2));
          assert (load_frame.tag == decided_tag_r[k]);
        end
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (rob_alloc && (alloc_stream == 1'b1));
      cover (rob_alloc && (seq_alloc_r[0] == SEQ_W'(2)));
      cover (decided_r[TRACK-1]);
      cover (core_wait[0]);
      cover (decide && (32'(u_disp.cand_core_r) == NUM_CORES - 1) && (i_slot_free[NUM_CORES-1] == '0));
    end
  end
`endif

endmodule
