// Dispatch of buffered frames to free core slots over the load bus.
module btn_disp
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int BUILD = BUILD_TRX,
    parameter int NUM_CORES = 8,
    parameter int SLOTS = 4,
    parameter int LBUF_SLOTS = 16,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LBUF ARRIVAL FIFO HEADS AND READ PORT
    input  logic        [          NUM_STREAMS-1:0]                  i_head_valid,
    input  logic        [          NUM_STREAMS-1:0][LBUF_SLOT_W-1:0] i_head_slot,
    input  frame_desc_t [          NUM_STREAMS-1:0]                  i_head_desc,
    output logic        [          NUM_STREAMS-1:0]                  o_head_pop,
    output logic                                                     o_lbuf_rd_en,
    output logic        [          LBUF_SLOT_W-1:0]                  o_lbuf_rd_slot,
    output logic        [                      1:0]                  o_lbuf_rd_pair,
    input  logic        [COLS_PER_BEAT*Z*LLR_W-1:0]                  i_lbuf_rd_data,
    output logic                                                     o_lbuf_free,
    output logic        [          LBUF_SLOT_W-1:0]                  o_lbuf_free_slot,

    // CODE TABLE ROWS, one cycle after the read
    output logic                                         o_row_rd_en,
    output logic                                         o_row_rd_bank,
    output logic      [       CODE_W-1:0]                o_row_rd_code,
    output logic      [              1:0]                o_row_rd_group,
    input  row_t      [ROWS_PER_BEAT-1:0]                i_row_rd_rows,
    input  code_cfg_t [    NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,

    // ROB ALLOCATION
    input  logic                   i_rob_alloc_ready,
    input  logic       [TAG_W-1:0] i_rob_alloc_tag,
    output logic                   o_rob_alloc,
    output rob_alloc_t             o_rob_alloc_info,

    // CORES
    input  logic        [            NUM_CORES-1:0]            i_core_park,
    input  logic        [            NUM_CORES-1:0][SLOTS-1:0] i_slot_free,
    output logic        [            NUM_CORES-1:0]            o_load_valid,
    output logic        [               SLOT_W-1:0]            o_load_slot,
    output logic        [                      1:0]            o_load_beat,
    output logic        [COLS_PER_BEAT*Z*LLR_W-1:0]            o_load_llr,
    output row_t        [        ROWS_PER_BEAT-1:0]            o_load_rows,
    output core_frame_t                                        o_load_frame,
    output logic        [            NUM_CORES-1:0]            o_core_loading
);

  localparam int CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int Z_SHIFT = $clog2(Z);
  localparam int LOAD_W = COLS_PER_BEAT * Z * LLR_W;
  localparam logic [1:0] LAST_BEAT = 2'(LOAD_BEATS - 1);

  // STREAM CHOICE
  logic [NUM_STREAMS-1:0] head_ready;
  logic                   pick_stream;
  logic                   last_stream_r;

  always_comb begin
    head_ready = i_head_valid;
    if (BUILD != BUILD_RX2) begin
      head_ready[1] = 1'b0;
    end
    if (head_ready[0] && head_ready[1]) begin
      pick_stream = ~last_stream_r;
    end else begin
      pick_stream = head_ready[1];
    end
  end

  // STAGED FRAME
  logic                          stage_valid_r;
  logic                          stage_take;
  logic        [LBUF_SLOT_W-1:0] stage_lbuf_slot_r;
  logic                          stage_bank_r;
  logic        [     CODE_W-1:0] stage_code_r;
  core_frame_t                   stage_frame_r;
  rob_alloc_t                    stage_alloc_r;
  frame_desc_t                   take_desc;
  code_cfg_t                     take_cfg;
  core_frame_t                   take_frame;
  rob_alloc_t                    take_alloc;
  logic                          decide;

  assign stage_take = ~stage_valid_r & (|head_ready);

  always_comb begin
    take_desc             = i_head_desc[pick_stream];
    take_cfg              = i_code_cfg[take_desc.bank][take_desc.code];

    take_frame            = '0;
    take_frame.rows       = take_cfg.rows;
    take_frame.offset     = take_cfg.offset;
    take_frame.order      = take_cfg.order;
    take_frame.max_iter   = take_desc.max_iter;
    take_frame.early_term = take_desc.early_term;
    take_frame.punct      = take_desc.punct;
    take_frame.shorten    = take_desc.shorten;
    take_frame.stream     = take_desc.stream;

    take_alloc            = '0;
    take_alloc.stream     = take_desc.stream;
    take_alloc.entry      = take_desc.entry;
    take_alloc.bank       = take_desc.bank;
    take_alloc.len_err    = take_desc.len_err;
    take_alloc.out_bits   = (FLIP_W'(NUM_COLS) - FLIP_W'(take_cfg.rows)) << Z_SHIFT;
    take_alloc.out_bits   = take_alloc.out_bits - FLIP_W'(take_desc.shorten);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      last_stream_r <= 1'b1;
    end else begin
      if (stage_take) begin
        stage_valid_r <= 1'b1;
        last_stream_r <= pick_stream;
      end else if (decide) begin
        stage_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_take) begin
      stage_lbuf_slot_r <= i_head_slot[pick_stream];
      stage_bank_r      <= take_desc.bank;
      stage_code_r      <= take_desc.code;
      stage_frame_r     <= take_frame;
      stage_alloc_r     <= take_alloc;
    end
  end

  always_comb begin
    o_head_pop = '0;
    o_head_pop[pick_stream] = stage_take;
  end

  // CORE AND SLOT CANDIDATE
  // The choice is registered, so a slot picked here is one cycle old when it
  // is used. Loads start at least three cycles apart, by which time the hold
  // of the previous choice is already visible to the search.
  logic [NUM_CORES-1:0][ SLOTS-1:0] held_r;
  logic [NUM_CORES-1:0][ SLOTS-1:0] slot_open;
  logic [NUM_CORES-1:0]             core_open;
  logic [NUM_CORES-1:0]             core_upper;
  logic [NUM_CORES-1:0][SLOT_W-1:0] core_first_slot;
  logic [   CORE_W-1:0]             rotate_r;
  logic [   CORE_W-1:0]             pick_core;
  logic                             cand_valid_r;
  logic [   CORE_W-1:0]             cand_core_r;
  logic [   SLOT_W-1:0]             cand_slot_r;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      slot_open[c] = i_slot_free[c] & ~held_r[c];
      core_open[c] = (|slot_open[c]) & ~i_core_park[c];
      core_upper[c] = core_open[c] && (c >= int'(rotate_r));
      core_first_slot[c] = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (slot_open[c][s]) begin
          core_first_slot[c] = SLOT_W'(s);
        end
      end
    end

    pick_core = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (core_open[c]) begin
        pick_core = CORE_W'(c);
      end
    end
    if (|core_upper) begin
      for (int c = NUM_CORES - 1; c >= 0; c--) begin
        if (core_upper[c]) begin
          pick_core = CORE_W'(c);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_core_r  <= '0;
      cand_slot_r  <= '0;
    end else begin
      cand_valid_r <= |core_open;
      cand_core_r  <= pick_core;
      cand_slot_r  <= core_first_slot[pick_core];
    end
  end

  // LOAD DECISION
  logic       rd_valid_r;
  logic [1:0] rd_beat_r;
  logic       read_open;

  assign read_open = ~rd_valid_r | (rd_beat_r == LAST_BEAT);
  assign decide = stage_valid_r & cand_valid_r & ~i_core_park[cand_core_r] &
                  i_rob_alloc_ready & read_open;

  assign o_rob_alloc = decide;
  assign o_rob_alloc_info = stage_alloc_r;

  // Held slots stay out of the search until the core lowers o_slot_free,
  // which also covers any pipeline registers on the load bus.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      rotate_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (decide && (cand_core_r == CORE_W'(c)) && (cand_slot_r == SLOT_W'(s))) begin
            held_r[c][s] <= 1'b1;
          end else if (!i_slot_free[c][s]) begin
            held_r[c][s] <= 1'b0;
          end
        end
      end
      if (decide) begin
        rotate_r <= (32'(cand_core_r) == NUM_CORES - 1) ? '0 : cand_core_r + 1'b1;
      end
    end
  end

  // READ ISSUE
  logic        [LBUF_SLOT_W-1:0] rd_lbuf_slot_r;
  logic                          rd_bank_r;
  logic        [     CODE_W-1:0] rd_code_r;
  logic        [     CORE_W-1:0] rd_core_r;
  logic        [     SLOT_W-1:0] rd_slot_r;
  core_frame_t                   rd_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_beat_r  <= '0;
    end else begin
      if (decide) begin
        rd_valid_r <= 1'b1;
        rd_beat_r  <= '0;
      end else if (rd_valid_r) begin
        rd_valid_r <= (rd_beat_r != LAST_BEAT);
        rd_beat_r  <= rd_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      rd_lbuf_slot_r <= stage_lbuf_slot_r;
      rd_bank_r      <= stage_bank_r;
      rd_code_r      <= stage_code_r;
      rd_core_r      <= cand_core_r;
      rd_slot_r      <= cand_slot_r;
      rd_frame_r     <= stage_frame_r;
      rd_frame_r.tag <= i_rob_alloc_tag;
    end
  end

  assign o_lbuf_rd_en     = rd_valid_r;
  assign o_lbuf_rd_slot   = rd_lbuf_slot_r;
  assign o_lbuf_rd_pair   = rd_beat_r;
  assign o_lbuf_free      = rd_valid_r & (rd_beat_r == LAST_BEAT);
  assign o_lbuf_free_slot = rd_lbuf_slot_r;

  assign o_row_rd_en      = rd_valid_r;
  assign o_row_rd_bank    = rd_bank_r;
  assign o_row_rd_code    = rd_code_r;
  assign o_row_rd_group   = rd_beat_r;

  // READ RETURN
  logic                     ret_valid_r;
  logic        [       1:0] ret_beat_r;
  logic        [CORE_W-1:0] ret_core_r;
  logic        [SLOT_W-1:0] ret_slot_r;
  core_frame_t              ret_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      ret_beat_r  <= rd_beat_r;
      ret_core_r  <= rd_core_r;
      ret_slot_r  <= rd_slot_r;
      ret_frame_r <= rd_frame_r;
    end
  end

  // LOAD BUS REGISTERS
  logic        [    NUM_CORES-1:0] load_valid_r;
  logic        [       SLOT_W-1:0] load_slot_r;
  logic        [              1:0] load_beat_r;
  logic        [       LOAD_W-1:0] load_llr_r;
  row_t        [ROWS_PER_BEAT-1:0] load_rows_r;
  core_frame_t                     load_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        load_valid_r[c] <= ret_valid_r && (ret_core_r == CORE_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_valid_r) begin
      load_slot_r  <= ret_slot_r;
      load_beat_r  <= ret_beat_r;
      load_llr_r   <= i_lbuf_rd_data;
      load_rows_r  <= i_row_rd_rows;
      load_frame_r <= ret_frame_r;
    end
  end

  assign o_load_valid = load_valid_r;
  assign o_load_slot  = load_slot_r;
  assign o_load_beat  = load_beat_r;
  assign o_load_llr   = load_llr_r;
  assign o_load_rows  = load_rows_r;
  assign o_load_frame = load_frame_r;

  // A core with a load on its way counts as busy for CORE_STS
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      o_core_loading[c] = |held_r[c];
    end
  end

  // ASSERTIONS
  if ((1 << Z_SHIFT) != Z) begin : g_z_check
    $error("Z must be a power of two");
  end

`ifndef SYNTHESIS
  logic                          load_any;
  logic        [  NUM_CORES-1:0] load_slot_free;

  logic                          prev_read_r;
  logic        [            1:0] prev_pair_r;
  logic        [LBUF_SLOT_W-1:0] prev_slot_r;
  logic                          prev_load_any_r;
  logic        [  NUM_CORES-1:0] prev_valid_r;
  logic        [            1:0] prev_beat_r;
  logic        [     SLOT_W-1:0] prev_load_slot_r;
  core_frame_t                   prev_frame_r;

  assign load_any = |o_load_valid;

  always_ff @(posedge i_clk) begin
    prev_read_r      <= o_lbuf_rd_en;
    prev_pair_r      <= o_lbuf_rd_pair;
    prev_slot_r      <= o_lbuf_rd_slot;
    prev_load_any_r  <= load_any;
    prev_valid_r     <= o_load_valid;
    prev_beat_r      <= o_load_beat;
    prev_load_slot_r <= o_load_slot;
    prev_frame_r     <= o_load_frame;
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      load_slot_free[c] = i_slot_free[c][o_load_slot];
    end
  end

  a_pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_head_pop & ~i_head_valid) == '0);
  a_pop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_head_pop));
  a_trx_stream0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (BUILD != BUILD_RX2) |-> !o_head_pop[1]);
  a_head_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_take |-> (i_head_desc[pick_stream].stream == pick_stream));
  a_code_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_take |-> take_cfg.valid);
  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rob_alloc |-> i_rob_alloc_ready);
  a_decide_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide |-> i_slot_free[cand_core_r][cand_slot_r] && !held_r[cand_core_r][cand_slot_r]);
  a_decide_unparked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> !i_core_park[cand_core_r]);
  a_decide_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |=> !decide ##1 !decide);
  a_read_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prev_read_r && (prev_pair_r != LAST_BEAT) |->
      o_lbuf_rd_en && (o_lbuf_rd_pair == prev_pair_r + 2'd1) && (o_lbuf_rd_slot == prev_slot_r));
  a_read_pair_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lbuf_rd_en |-> (o_lbuf_rd_pair <= LAST_BEAT));
  a_free_last_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lbuf_free |-> o_lbuf_rd_en && (o_lbuf_rd_pair == LAST_BEAT));
  a_load_one_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_load_valid));
  a_load_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prev_load_any_r && (prev_beat_r != LAST_BEAT) |->
      (o_load_valid == prev_valid_r) && (o_load_beat == prev_beat_r + 2'd1) &&
      (o_load_slot == prev_load_slot_r) && (o_load_frame == prev_frame_r));
  a_load_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_any && !prev_load_any_r |-> (o_load_beat == 2'd0));
  a_load_to_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_any && (o_load_beat == 2'd0) |-> ((o_load_valid & ~load_slot_free) == '0));
`endif

endmodule
