// Codec top level shared by the TRX, RX2 and FH builds.
module btn_top
  import btn_pkg::*;
  import btn_enc_pkg::*;
#(
    parameter int BUILD = BUILD_TRX,
    parameter int Z = 64,
    parameter int NUM_CORES = 8,
    parameter int SLOTS = 4,
    parameter int NUM_CODES = 8,
    parameter int ROB_DEPTH = 72,
    parameter int LOAD_STAGES = 1,  // extra registers on the load bus
    parameter int UNLOAD_STAGES = 0,  // extra registers on the unload beats
    parameter bit HARQ = 1'b0,  // combining on stream 0, TRX only
    localparam int NUM_PORTS = (BUILD == BUILD_RX2) ? 2 : 1,
    localparam int LANES = (BUILD == BUILD_RX2) ? 4 * Z : 8 * Z,
    localparam int LLR_KEEP_W = LANES * LLR_W / 8,
    localparam int LLR_TUSER_W = HARQ ? TUSER_FH_IN_W : TUSER_IN_W,
    localparam int OUT_TUSER_W = HARQ ? TUSER_FH_OUT_W : TUSER_OUT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // LLR INGRESS, port p carries stream p
    input  logic [NUM_PORTS-1:0]                  i_llr_tvalid,
    output logic [NUM_PORTS-1:0]                  o_llr_tready,
    input  logic [NUM_PORTS-1:0][LANES*LLR_W-1:0] i_llr_tdata,
    input  logic [NUM_PORTS-1:0][ LLR_KEEP_W-1:0] i_llr_tkeep,
    input  logic [NUM_PORTS-1:0]                  i_llr_tlast,
    input  logic [NUM_PORTS-1:0][LLR_TUSER_W-1:0] i_llr_tuser,

    // EGRESS
    output logic                         o_out_tvalid,
    input  logic                         i_out_tready,
    output logic [  COLS_PER_BEAT*Z-1:0] o_out_tdata,
    output logic [COLS_PER_BEAT*Z/8-1:0] o_out_tkeep,
    output logic                         o_out_tlast,
    output logic [      OUT_TUSER_W-1:0] o_out_tuser,

    // ENCODER
    input  logic                         i_enc_tvalid,
    output logic                         o_enc_tready,
    input  logic [  COLS_PER_BEAT*Z-1:0] i_enc_tdata,
    input  logic [COLS_PER_BEAT*Z/8-1:0] i_enc_tkeep,
    input  logic                         i_enc_tlast,
    input  logic [       TUSER_IN_W-1:0] i_enc_tuser,
    output logic                         o_cw_tvalid,
    input  logic                         i_cw_tready,
    output logic [  COLS_PER_WORD*Z-1:0] o_cw_tdata,
    output logic [                Z-1:0] o_cw_tkeep,
    output logic                         o_cw_tlast,
    output logic [       TUSER_CW_W-1:0] o_cw_tuser,

    // APB4 AND INTERRUPT
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [          31:0] o_prdata,
    output logic                  o_pslverr,
    output logic                  o_irq
);

  localparam int LBUF_SLOTS = 16;
  localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS);
  localparam int LBUF_OCC_W = $clog2(LBUF_SLOTS + 1);
  localparam int ROB_OCC_W = $clog2(ROB_DEPTH + 1);
  localparam int WORD_W = COLS_PER_WORD * Z * LLR_W;
  localparam int LOAD_LLR_W = COLS_PER_BEAT * Z * LLR_W;
  localparam int UNLOAD_W = COLS_PER_BEAT * Z;

  // CONTROL AND STATUS
  logic                                              ct_req;
  logic                                              ct_write;
  logic         [   APB_ADDR_W-1:0]                  ct_addr;
  logic         [             31:0]                  ct_wdata;
  logic                                              ct_ack;
  logic         [             31:0]                  ct_rdata;
  logic                                              ct_err;
  mcs_map_t     [  NUM_STREAMS-1:0]                  map_shadow;
  mcs_map_t     [  NUM_STREAMS-1:0]                  map_active;
  logic         [  NUM_STREAMS-1:0]                  commit_pending;
  logic         [  NUM_STREAMS-1:0]                  commit_landed;
  code_cfg_t    [    NUM_BANKS-1:0][  MAX_CODES-1:0] code_cfg;
  logic                                              early_term;
  logic         [  NUM_STREAMS-1:0]                  abort;
  logic         [    NUM_CORES-1:0]                  core_park;
  logic         [    NUM_CORES-1:0]                  core_busy;
  logic         [    NUM_CORES-1:0]                  core_loading;

  // PER-STREAM INGRESS EVENTS
  logic         [  NUM_STREAMS-1:0]                  in_frame;
  logic         [  NUM_STREAMS-1:0]                  frame_end;
  logic         [  NUM_STREAMS-1:0]                  ref_inc;
  logic         [  NUM_STREAMS-1:0]                  ref_inc_bank;
  logic         [  NUM_STREAMS-1:0]                  hdr_err;
  logic         [  NUM_STREAMS-1:0]                  len_err;

  // INGRESS TO LBUF
  logic         [    NUM_PORTS-1:0]                  alloc_valid;
  logic         [    NUM_PORTS-1:0][LBUF_SLOT_W-1:0] alloc_slot;
  logic         [    NUM_PORTS-1:0]                  alloc_take;
  logic         [    NUM_PORTS-1:0]                  alloc_stream;
  logic         [    NUM_PORTS-1:0]                  wr_valid;
  logic         [    NUM_PORTS-1:0]                  wr_ready;
  logic         [    NUM_PORTS-1:0][LBUF_SLOT_W-1:0] wr_slot;
  logic         [    NUM_PORTS-1:0][            2:0] wr_word;
  logic         [    NUM_PORTS-1:0][     WORD_W-1:0] wr_data;
  logic         [    NUM_PORTS-1:0]                  wr_last;
  frame_desc_t  [    NUM_PORTS-1:0]                  wr_desc;

  // INGRESS WORDS AHEAD OF THE COMBINER
  logic         [    NUM_PORTS-1:0]                  ing_wr_valid;
  logic         [    NUM_PORTS-1:0]                  ing_wr_ready;
  logic         [    NUM_PORTS-1:0][LBUF_SLOT_W-1:0] ing_wr_slot;
  logic         [    NUM_PORTS-1:0][            2:0] ing_wr_word;
  logic         [    NUM_PORTS-1:0][     WORD_W-1:0] ing_wr_data;
  logic         [    NUM_PORTS-1:0]                  ing_wr_last;
  frame_desc_t  [    NUM_PORTS-1:0]                  ing_wr_desc;

  // HARQ DECISION AND INVALIDATION
  logic         [    NUM_PORTS-1:0]                  harq_hdr_valid;
  harq_hdr_t    [    NUM_PORTS-1:0]                  harq_hdr;
  harq_status_t [    NUM_PORTS-1:0]                  harq_status;
  logic         [    NUM_PORTS-1:0]                  harq_drop;
  logic         [    NUM_PORTS-1:0][     PROC_W-1:0] harq_drop_process;
  logic         [   HARQ_PROCS-1:0]                  harq_flush;
  logic         [   HARQ_PROCS-1:0]                  harq_valid;
  logic                                              harq_miss;
  logic                                              bank_open;
  logic                                              bank_open_bank;

  // LBUF TO DISPATCH
  logic         [  NUM_STREAMS-1:0]                  head_valid;
  logic         [  NUM_STREAMS-1:0][LBUF_SLOT_W-1:0] head_slot;
  frame_desc_t  [  NUM_STREAMS-1:0]                  head_desc;
  logic         [  NUM_STREAMS-1:0]                  head_pop;
  logic                                              lbuf_rd_en;
  logic         [  LBUF_SLOT_W-1:0]                  lbuf_rd_slot;
  logic         [              1:0]                  lbuf_rd_pair;
  logic         [   LOAD_LLR_W-1:0]                  lbuf_rd_data;
  logic                                              lbuf_free;
  logic         [  LBUF_SLOT_W-1:0]                  lbuf_free_slot;
  logic         [  NUM_STREAMS-1:0][ LBUF_OCC_W-1:0] lbuf_occupancy;
  logic         [   LBUF_OCC_W-1:0]                  lbuf_peak;

  // DISPATCH TO CODE TABLE
  logic                                              row_rd_en;
  logic                                              row_rd_bank;
  logic         [       CODE_W-1:0]                  row_rd_code;
  logic         [              1:0]                  row_rd_group;
  row_t         [ROWS_PER_BEAT-1:0]                  row_rd_rows;

  // DISPATCH TO ROB
  logic                                              rob_alloc_ready;
  logic         [        TAG_W-1:0]                  rob_alloc_tag;
  logic                                              rob_alloc;
  rob_alloc_t                                        rob_alloc_info;
  logic                                              ref_dec;
  logic                                              ref_dec_bank;
  logic         [    ROB_OCC_W-1:0]                  rob_occupancy;
  logic         [    ROB_OCC_W-1:0]                  rob_peak;

  // EGRESS STATUS, split from the FH TUSER
  logic         [  TUSER_OUT_W-1:0]                  out_status;
  logic         [HARQ_STATUS_W-1:0]                  out_harq;

  // LOAD BUS, at the dispatcher and at the cores
  logic         [    NUM_CORES-1:0]                  disp_load_valid;
  logic         [              1:0]                  disp_load_beat;
  logic         [   LOAD_LLR_W-1:0]                  disp_load_llr;
  row_t         [ROWS_PER_BEAT-1:0]                  disp_load_rows;
  core_frame_t                                       disp_load_frame;
  logic         [    NUM_CORES-1:0]                  load_valid;
  logic         [              1:0]                  load_beat;
  logic         [   LOAD_LLR_W-1:0]                  load_llr;
  row_t         [ROWS_PER_BEAT-1:0]                  load_rows;
  core_frame_t                                       load_frame;
  logic         [    NUM_CORES-1:0]                  stage_free;
  logic         [    NUM_CORES-1:0][      SLOTS-1:0] slot_free;
  logic         [    NUM_CORES-1:0]                  core_idle;
  logic         [    NUM_CORES-1:0]                  slot_release;
  logic         [    NUM_CORES-1:0]                  slot_release_stream;
  logic         [    NUM_CORES-1:0][     STOP_W-1:0] next_stop;

  // UNLOAD BUS, at the cores and at the ROB
  logic         [    NUM_CORES-1:0]                  core_done;
  logic         [    NUM_CORES-1:0]                  unload_start;
  logic         [    NUM_CORES-1:0]                  core_unload_valid;
  logic         [    NUM_CORES-1:0][            1:0] core_unload_beat;
  logic         [    NUM_CORES-1:0][   UNLOAD_W-1:0] core_unload_data;
  core_status_t [    NUM_CORES-1:0]                  core_unload_status;
  logic         [    NUM_CORES-1:0]                  unload_valid;
  logic         [    NUM_CORES-1:0][            1:0] unload_beat;
  logic         [    NUM_CORES-1:0][   UNLOAD_W-1:0] unload_data;
  core_status_t [    NUM_CORES-1:0]                  unload_status;

  // ENCODER AND ITS CODE-TABLE COPY
  logic                                              enc_rd_en;
  logic                                              enc_rd_bank;
  logic         [       CODE_W-1:0]                  enc_rd_code;
  logic         [              2:0]                  enc_rd_group;
  enc_mask_t                                         enc_rd_mask;
  enc_shift_t                                        enc_rd_shift;
  enc_stair_t                                        enc_rd_diag;
  enc_stair_t                                        enc_rd_sub;
  logic                                              enc_ref_dec;
  logic                                              enc_ref_dec_bank;
  logic                                              enc_frame_sent;  // to the statistics
  logic         [      ENTRY_W-1:0]                  enc_frame_entry;

  // POLICY SETTINGS
  gov_cfg_t     [  NUM_STREAMS-1:0]                  gov_cfg;
  disp_cfg_t                                         disp_cfg;
  logic         [  NUM_STREAMS-1:0]                  abort_next;

  // ITERATION LIMIT
  logic         [  NUM_STREAMS-1:0][     ITER_W-1:0] iter_limit;

  // DISPATCH POLICY
  logic         [  NUM_STREAMS-1:0]                  core_wait;
  logic         [  NUM_STREAMS-1:0]                  slot_wait;
  logic         [  NUM_STREAMS-1:0][  ROB_OCC_W-1:0] rob_held;

  // GOVERNOR
  btn_gov u_gov (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(gov_cfg),
      .i_occupancy(lbuf_occupancy),
      .i_core_wait(core_wait),
      .o_limit(iter_limit)
  );

  // STATISTICS
  logic                                       stat_snapshot;
  logic [   NUM_STREAMS-1:0][ WIN_LOG2_W-1:0] win_log2n;
  logic                                       win_restart;
  logic [   NUM_STREAMS-1:0][ WIN_MEAN_W-1:0] win_mean;
  logic [   NUM_STREAMS-1:0][WIN_COUNT_W-1:0] win_count;
  logic [   NUM_STREAMS-1:0]                  win_done;
  logic                                       st_req;
  logic                                       st_stream;
  logic [       ENTRY_W-1:0]                  st_entry;
  logic [STAT_COUNTER_W-1:0]                  st_counter;
  logic                                       st_ack;
  logic [        STAT_W-1:0]                  st_rdata;
  logic [   NUM_STREAMS-1:0]                  stat_in_valid;
  logic [   NUM_STREAMS-1:0]                  stat_in_ready;
  logic [   NUM_STREAMS-1:0]                  stat_in_last;
  logic [   NUM_STREAMS-1:0][    ENTRY_W-1:0] stat_in_entry;

  // REGISTER BLOCK
  btn_csr #(
      .Z(Z),
      .BUILD(BUILD),
      .HARQ(HARQ),
      .NUM_CORES(NUM_CORES),
      .SLOTS(SLOTS),
      .NUM_CODES(NUM_CODES),
      .ROB_DEPTH(ROB_DEPTH),
      .LBUF_OCC_W(LBUF_OCC_W),
      .ROB_OCC_W(ROB_OCC_W)
  ) u_csr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_pready(o_pready),
      .o_prdata(o_prdata),
      .o_pslverr(o_pslverr),
      .o_irq(o_irq),
      .o_ct_req(ct_req),
      .o_ct_write(ct_write),
      .o_ct_addr(ct_addr),
      .o_ct_wdata(ct_wdata),
      .i_ct_ack(ct_ack),
      .i_ct_rdata(ct_rdata),
      .i_ct_err(ct_err),
      .o_map_shadow(map_shadow),
      .i_commit_pending(commit_pending),
      .i_commit_landed(commit_landed),
      .o_early_term(early_term),
      .o_abort(abort),
      .o_abort_next(abort_next),
      .i_hdr_err(hdr_err),
      .i_len_err(len_err),
      .o_core_park(core_park),
      .i_core_busy(core_busy),
      .i_lbuf_occupancy(lbuf_occupancy),
      .i_lbuf_peak(lbuf_peak),
      .i_rob_occupancy(rob_occupancy),
      .i_rob_peak(rob_peak),
      .o_gov_cfg(gov_cfg),
      .i_gov_limit(iter_limit),
      .o_disp_cfg(disp_cfg),
      .o_stat_snapshot(stat_snapshot),
      .o_win_log2n(win_log2n),
      .o_win_restart(win_restart),
      .i_win_mean(win_mean),
      .i_win_count(win_count),
      .i_win_done(win_done),
      .o_st_req(st_req),
      .o_st_stream(st_stream),
      .o_st_entry(st_entry),
      .o_st_counter(st_counter),
      .i_st_ack(st_ack),
      .i_st_rdata(st_rdata),
      .o_harq_flush(harq_flush),
      .i_harq_valid(harq_valid),
      .i_harq_miss(harq_miss)
  );

  // STATISTICS
  // Stream p counts at LLR port p. TRX stream 1 counts at the encoder input,
  // and its encoded frames come from the encoder output.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_stat_port
    assign stat_in_valid[port] = i_llr_tvalid[port];
    assign stat_in_ready[port] = o_llr_tready[port];
    assign stat_in_last[port]  = i_llr_tlast[port];
    assign stat_in_entry[port] = i_llr_tuser[port][ENTRY_W-1:0];
  end

  if (BUILD == BUILD_TRX) begin : g_stat_enc
    assign stat_in_valid[1] = i_enc_tvalid;
    assign stat_in_ready[1] = o_enc_tready;
    assign stat_in_last[1]  = i_enc_tlast;
    assign stat_in_entry[1] = i_enc_tuser[ENTRY_W-1:0];
  end

  btn_stat #(
      .BUILD(BUILD),
      .HARQ (HARQ)
  ) u_stat (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(stat_in_valid),
      .i_in_ready(stat_in_ready),
      .i_in_last(stat_in_last),
      .i_in_entry(stat_in_entry),
      .i_in_abort(abort),
      .i_out_valid(o_out_tvalid),
      .i_out_ready(i_out_tready),
      .i_out_last(o_out_tlast),
      .i_out_status(out_status),
      .i_out_harq(out_harq),
      .i_cw_done(enc_frame_sent),
      .i_cw_entry(enc_frame_entry),
      .i_snapshot(stat_snapshot),
      .i_win_log2n(win_log2n),
      .i_win_restart(win_restart),
      .o_win_mean(win_mean),
      .o_win_count(win_count),
      .o_win_done(win_done),
      .i_rd_req(st_req),
      .i_rd_stream(st_stream),
      .i_rd_entry(st_entry),
      .i_rd_counter(st_counter),
      .o_rd_ack(st_ack),
      .o_rd_data(st_rdata)
  );

  // CODE TABLE
  btn_ctab #(
      .Z(Z),
      .NUM_CODES(NUM_CODES)
  ) u_ctab (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg_req(ct_req),
      .i_reg_write(ct_write),
      .i_reg_addr(ct_addr),
      .i_reg_wdata(ct_wdata),
      .o_reg_ack(ct_ack),
      .o_reg_rdata(ct_rdata),
      .o_reg_err(ct_err),
      .i_map_shadow(map_shadow),
      .o_map_active(map_active),
      .o_commit_pending(commit_pending),
      .o_commit_landed(commit_landed),
      .i_in_frame(in_frame),
      .i_frame_end(frame_end),
      .i_ref_inc(ref_inc),
      .i_ref_inc_bank(ref_inc_bank),
      .i_ref_dec(ref_dec),
      .i_ref_dec_bank(ref_dec_bank),
      .i_enc_ref_dec(enc_ref_dec),
      .i_enc_ref_dec_bank(enc_ref_dec_bank),
      .o_code_cfg(code_cfg),
      .i_row_rd_en(row_rd_en),
      .i_row_rd_bank(row_rd_bank),
      .i_row_rd_code(row_rd_code),
      .i_row_rd_group(row_rd_group),
      .o_row_rd_rows(row_rd_rows),
      .i_enc_rd_en(enc_rd_en),
      .i_enc_rd_bank(enc_rd_bank),
      .i_enc_rd_code(enc_rd_code),
      .i_enc_rd_group(enc_rd_group),
      .o_enc_rd_mask(enc_rd_mask),
      .o_enc_rd_shift(enc_rd_shift),
      .o_enc_rd_diag(enc_rd_diag),
      .o_enc_rd_sub(enc_rd_sub),
      .o_bank_open(bank_open),
      .o_bank_open_bank(bank_open_bank)
  );

  // INGRESS PORTS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ing
    btn_ing #(
        .Z(Z),
        .LANES(LANES),
        .PORT_STREAM(port),
        .LBUF_SLOTS(LBUF_SLOTS),
        .HARQ(HARQ)
    ) u_ing (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_llr_tvalid(i_llr_tvalid[port]),
        .o_llr_tready(o_llr_tready[port]),
        .i_llr_tdata(i_llr_tdata[port]),
        .i_llr_tkeep(i_llr_tkeep[port]),
        .i_llr_tlast(i_llr_tlast[port]),
        .i_llr_tuser(i_llr_tuser[port]),
        .i_map(map_active[port]),
        .i_code_cfg(code_cfg),
        .i_early_term(early_term),
        .i_abort(abort[port]),
        .i_abort_next(abort_next[port]),
        .o_in_frame(in_frame[port]),
        .o_frame_end(frame_end[port]),
        .o_ref_inc(ref_inc[port]),
        .o_ref_bank(ref_inc_bank[port]),
        .o_hdr_err(hdr_err[port]),
        .o_len_err(len_err[port]),
        .o_harq_hdr_valid(harq_hdr_valid[port]),
        .o_harq_hdr(harq_hdr[port]),
        .i_harq_status(harq_status[port]),
        .o_harq_drop(harq_drop[port]),
        .o_harq_drop_process(harq_drop_process[port]),
        .i_alloc_valid(alloc_valid[port]),
        .i_alloc_slot(alloc_slot[port]),
        .o_alloc_take(alloc_take[port]),
        .o_wr_valid(ing_wr_valid[port]),
        .i_wr_ready(ing_wr_ready[port]),
        .o_wr_slot(ing_wr_slot[port]),
        .o_wr_word(ing_wr_word[port]),
        .o_wr_data(ing_wr_data[port]),
        .o_wr_last(ing_wr_last[port]),
        .o_wr_desc(ing_wr_desc[port])
    );

    assign alloc_stream[port] = 1'(port);

    // HARQ COMBINING
    // Stream 0 words pass the combiner on their way to the LLR buffer, which
    // sees them a few cycles later with the same order and handshake.
    if (HARQ && (port == HARQ_STREAM)) begin : g_harq
      btn_harq #(
          .Z(Z),
          .LBUF_SLOTS(LBUF_SLOTS)
      ) u_harq (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_hdr_valid(harq_hdr_valid[port]),
          .i_hdr(harq_hdr[port]),
          .o_hdr_status(harq_status[port]),
          .o_miss(harq_miss),
          .i_drop(harq_drop[port]),
          .i_drop_process(harq_drop_process[port]),
          .i_flush(harq_flush),
          .i_bank_open(bank_open),
          .i_bank_open_bank(bank_open_bank),
          .o_valid(harq_valid),
          .i_wr_valid(ing_wr_valid[port]),
          .o_wr_ready(ing_wr_ready[port]),
          .i_wr_slot(ing_wr_slot[port]),
          .i_wr_word(ing_wr_word[port]),
          .i_wr_data(ing_wr_data[port]),
          .i_wr_last(ing_wr_last[port]),
          .i_wr_desc(ing_wr_desc[port]),
          .o_wr_valid(wr_valid[port]),
          .i_wr_ready(wr_ready[port]),
          .o_wr_slot(wr_slot[port]),
          .o_wr_word(wr_word[port]),
          .o_wr_data(wr_data[port]),
          .o_wr_last(wr_last[port]),
          .o_wr_desc(wr_desc[port])
      );
    end else begin : g_direct
      logic unused_harq;

      assign wr_valid[port] = ing_wr_valid[port];
      assign ing_wr_ready[port] = wr_ready[port];
      assign wr_slot[port] = ing_wr_slot[port];
      assign wr_word[port] = ing_wr_word[port];
      assign wr_data[port] = ing_wr_data[port];
      assign wr_last[port] = ing_wr_last[port];
      assign wr_desc[port] = ing_wr_desc[port];
      assign harq_status[port] = '0;
      assign unused_harq = ^{harq_hdr_valid[port], harq_hdr[port], harq_drop[port], harq_drop_process[port]};
    end

    // A port keeps its stream's buffer reserve through a frame in progress, so
    // the slot for its next first beat is held back while this frame is written.
    assign slot_wait[port] = in_frame[port];
  end

  // TRX stream 1 has no LLR port, and the policy has no effect in TRX.
  for (genvar stream = NUM_PORTS; stream < NUM_STREAMS; stream++) begin : g_no_ing
    assign slot_wait[stream] = 1'b0;
  end

  // LLR BUFFER
  btn_lbuf #(
      .Z(Z),
      .NUM_PORTS(NUM_PORTS),
      .SLOTS(LBUF_SLOTS)
  ) u_lbuf (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_slot(alloc_slot),
      .i_alloc_take(alloc_take),
      .i_alloc_stream(alloc_stream),
      .i_rsv(disp_cfg.rsv_lbuf),
      .i_slot_wait(slot_wait),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_slot(wr_slot),
      .i_wr_word(wr_word),
      .i_wr_data(wr_data),
      .i_wr_last(wr_last),
      .i_wr_desc(wr_desc),
      .o_head_valid(head_valid),
      .o_head_slot(head_slot),
      .o_head_desc(head_desc),
      .i_head_pop(head_pop),
      .i_rd_en(lbuf_rd_en),
      .i_rd_slot(lbuf_rd_slot),
      .i_rd_pair(lbuf_rd_pair),
      .o_rd_data(lbuf_rd_data),
      .i_free(lbuf_free),
      .i_free_slot(lbuf_free_slot),
      .o_occupancy(lbuf_occupancy),
      .o_occupancy_peak(lbuf_peak)
  );

  // DISPATCH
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
      .o_lbuf_rd_en(lbuf_rd_en),
      .o_lbuf_rd_slot(lbuf_rd_slot),
      .o_lbuf_rd_pair(lbuf_rd_pair),
      .i_lbuf_rd_data(lbuf_rd_data),
      .o_lbuf_free(lbuf_free),
      .o_lbuf_free_slot(lbuf_free_slot),
      .o_row_rd_en(row_rd_en),
      .o_row_rd_bank(row_rd_bank),
      .o_row_rd_code(row_rd_code),
      .o_row_rd_group(row_rd_group),
      .i_row_rd_rows(row_rd_rows),
      .i_code_cfg(code_cfg),
      .i_rob_alloc_ready(rob_alloc_ready),
      .i_rob_alloc_tag(rob_alloc_tag),
      .o_rob_alloc(rob_alloc),
      .o_rob_alloc_info(rob_alloc_info),
      .i_rob_held(rob_held),
      .i_cfg(disp_cfg),
      .o_core_wait(core_wait),
      .i_core_park(core_park),
      .i_stage_free(stage_free),
      .i_slot_free(slot_free),
      .i_slot_release(slot_release),
      .i_slot_release_stream(slot_release_stream),
      .i_next_stop(next_stop),
      .o_load_valid(disp_load_valid),
      .o_load_beat(disp_load_beat),
      .o_load_llr(disp_load_llr),
      .o_load_rows(disp_load_rows),
      .o_load_frame(disp_load_frame),
      .o_core_loading(core_loading)
  );

  // LOAD BUS STAGES
  if (LOAD_STAGES == 0) begin : g_load_direct
    assign load_valid = disp_load_valid;
    assign load_beat  = disp_load_beat;
    assign load_llr   = disp_load_llr;
    assign load_rows  = disp_load_rows;
    assign load_frame = disp_load_frame;
  end else begin : g_load_pipe
    logic        [    NUM_CORES-1:0] valid_r[LOAD_STAGES];
    logic        [              1:0] beat_r [LOAD_STAGES];
    logic        [   LOAD_LLR_W-1:0] llr_r  [LOAD_STAGES];
    row_t        [ROWS_PER_BEAT-1:0] rows_r [LOAD_STAGES];
    core_frame_t                     frame_r[LOAD_STAGES];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int stage = 0; stage < LOAD_STAGES; stage++) begin
          valid_r[stage] <= '0;
        end
      end else begin
        valid_r[0] <= disp_load_valid;
        for (int stage = 1; stage < LOAD_STAGES; stage++) begin
          valid_r[stage] <= valid_r[stage-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (|disp_load_valid) begin
        beat_r[0]  <= disp_load_beat;
        llr_r[0]   <= disp_load_llr;
        rows_r[0]  <= disp_load_rows;
        frame_r[0] <= disp_load_frame;
      end
      for (int stage = 1; stage < LOAD_STAGES; stage++) begin
        if (|valid_r[stage-1]) begin
          beat_r[stage]  <= beat_r[stage-1];
          llr_r[stage]   <= llr_r[stage-1];
          rows_r[stage]  <= rows_r[stage-1];
          frame_r[stage] <= frame_r[stage-1];
        end
      end
    end

    assign load_valid = valid_r[LOAD_STAGES-1];
    assign load_beat  = beat_r[LOAD_STAGES-1];
    assign load_llr   = llr_r[LOAD_STAGES-1];
    assign load_rows  = rows_r[LOAD_STAGES-1];
    assign load_frame = frame_r[LOAD_STAGES-1];
  end

  // DECODER CORES
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    btn_core #(
        .Z(Z),
        .SLOTS(SLOTS),
        .NUM_CORES(NUM_CORES)
    ) u_core (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load_valid(load_valid[core]),
        .i_load_beat(load_beat),
        .i_load_llr(load_llr),
        .i_load_rows(load_rows),
        .i_load_frame(load_frame),
        .o_stage_free(stage_free[core]),
        .o_slot_free(slot_free[core]),
        .o_idle(core_idle[core]),
        .o_slot_release(slot_release[core]),
        .o_slot_release_stream(slot_release_stream[core]),
        .o_next_stop(next_stop[core]),
        .i_limit(iter_limit),
        .o_done(core_done[core]),
        .i_unload_start(unload_start[core]),
        .o_unload_valid(core_unload_valid[core]),
        .o_unload_beat(core_unload_beat[core]),
        .o_unload_data(core_unload_data[core]),
        .o_unload_status(core_unload_status[core])
    );

    // A core reads parked only when it is idle with no load on its way.
    assign core_busy[core] = ~core_idle[core] || core_loading[core];
  end

  // UNLOAD BUS STAGES
  // Each stage adds one cycle to the start-to-beat latency that the ROB
  // schedules its result RAM writes by.
  if (UNLOAD_STAGES == 0) begin : g_unload_direct
    assign unload_valid  = core_unload_valid;
    assign unload_beat   = core_unload_beat;
    assign unload_data   = core_unload_data;
    assign unload_status = core_unload_status;
  end else begin : g_unload_pipe
    logic         [NUM_CORES-1:0]               valid_r [UNLOAD_STAGES];
    logic         [NUM_CORES-1:0][         1:0] beat_r  [UNLOAD_STAGES];
    logic         [NUM_CORES-1:0][UNLOAD_W-1:0] data_r  [UNLOAD_STAGES];
    core_status_t [NUM_CORES-1:0]               status_r[UNLOAD_STAGES];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int stage = 0; stage < UNLOAD_STAGES; stage++) begin
          valid_r[stage] <= '0;
        end
      end else begin
        valid_r[0] <= core_unload_valid;
        for (int stage = 1; stage < UNLOAD_STAGES; stage++) begin
          valid_r[stage] <= valid_r[stage-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_unload_valid[core]) begin
          beat_r[0][core]   <= core_unload_beat[core];
          data_r[0][core]   <= core_unload_data[core];
          status_r[0][core] <= core_unload_status[core];
        end
        for (int stage = 1; stage < UNLOAD_STAGES; stage++) begin
          if (valid_r[stage-1][core]) begin
            beat_r[stage][core]   <= beat_r[stage-1][core];
            data_r[stage][core]   <= data_r[stage-1][core];
            status_r[stage][core] <= status_r[stage-1][core];
          end
        end
      end
    end

    assign unload_valid  = valid_r[UNLOAD_STAGES-1];
    assign unload_beat   = beat_r[UNLOAD_STAGES-1];
    assign unload_data   = data_r[UNLOAD_STAGES-1];
    assign unload_status = status_r[UNLOAD_STAGES-1];
  end

  // REORDER BUFFER AND EGRESS
  btn_rob #(
      .Z(Z),
      .BUILD(BUILD),
      .NUM_CORES(NUM_CORES),
      .DEPTH(ROB_DEPTH),
      .LATENCY(UNLOAD_LATENCY + UNLOAD_STAGES),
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
      .o_ref_bank(ref_dec_bank),
      .o_out_tvalid(o_out_tvalid),
      .i_out_tready(i_out_tready),
      .o_out_tdata(o_out_tdata),
      .o_out_tkeep(o_out_tkeep),
      .o_out_tlast(o_out_tlast),
      .o_out_tuser(out_status),
      .o_out_harq(out_harq),
      .o_occupancy(rob_occupancy),
      .o_occupancy_peak(rob_peak),
      .o_stream_occupancy(rob_held)
  );

  // The FH egress TUSER carries the HARQ status above the egress status.
  if (HARQ) begin : g_out_harq
    assign o_out_tuser = {out_harq, out_status};
  end else begin : g_out_status
    assign o_out_tuser = out_status;
  end

  // Builds without HARQ leave the combiner events of the register block and
  // the code table unread.
  if (!HARQ) begin : g_no_harq
    logic unused_harq;

    assign harq_valid  = '0;
    assign harq_miss   = 1'b0;
    assign unused_harq = ^{harq_flush, bank_open, bank_open_bank, out_harq};
  end

  // ENCODER
  // TRX encodes stream 1, so its frame events and releases come from the
  // encoder. RX2 has no encoder and its encoder ports stay idle.
  if (BUILD == BUILD_TRX) begin : g_enc
    btn_enc #(
        .Z(Z),
        .NUM_CODES(NUM_CODES)
    ) u_enc (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_enc_tvalid(i_enc_tvalid),
        .o_enc_tready(o_enc_tready),
        .i_enc_tdata(i_enc_tdata),
        .i_enc_tkeep(i_enc_tkeep),
        .i_enc_tlast(i_enc_tlast),
        .i_enc_tuser(i_enc_tuser),
        .o_cw_tvalid(o_cw_tvalid),
        .i_cw_tready(i_cw_tready),
        .o_cw_tdata(o_cw_tdata),
        .o_cw_tkeep(o_cw_tkeep),
        .o_cw_tlast(o_cw_tlast),
        .o_cw_tuser(o_cw_tuser),
        .i_map(map_active[NUM_STREAMS-1]),
        .i_code_cfg(code_cfg),
        .i_abort(abort[NUM_STREAMS-1]),
        .i_abort_next(abort_next[NUM_STREAMS-1]),
        .o_in_frame(in_frame[NUM_STREAMS-1]),
        .o_frame_end(frame_end[NUM_STREAMS-1]),
        .o_ref_inc(ref_inc[NUM_STREAMS-1]),
        .o_ref_bank(ref_inc_bank[NUM_STREAMS-1]),
        .o_hdr_err(hdr_err[NUM_STREAMS-1]),
        .o_len_err(len_err[NUM_STREAMS-1]),
        .o_ref_dec(enc_ref_dec),
        .o_ref_dec_bank(enc_ref_dec_bank),
        .o_frame_sent(enc_frame_sent),
        .o_frame_entry(enc_frame_entry),
        .o_enc_rd_en(enc_rd_en),
        .o_enc_rd_bank(enc_rd_bank),
        .o_enc_rd_code(enc_rd_code),
        .o_enc_rd_group(enc_rd_group),
        .i_enc_rd_mask(enc_rd_mask),
        .i_enc_rd_shift(enc_rd_shift),
        .i_enc_rd_diag(enc_rd_diag),
        .i_enc_rd_sub(enc_rd_sub)
    );
  end else begin : g_no_enc
    assign enc_rd_en        = 1'b0;
    assign enc_rd_bank      = 1'b0;
    assign enc_rd_code      = '0;
    assign enc_rd_group     = '0;
    assign enc_ref_dec      = 1'b0;
    assign enc_ref_dec_bank = 1'b0;
    assign enc_frame_sent   = 1'b0;
    assign enc_frame_entry  = '0;
    assign o_enc_tready     = 1'b0;
    assign o_cw_tvalid      = 1'b0;
    assign o_cw_tdata       = '0;
    assign o_cw_tkeep       = '0;
    assign o_cw_tlast       = 1'b0;
    assign o_cw_tuser       = '0;
  end

  // ASSERTIONS
  if (HARQ && (BUILD == BUILD_RX2)) begin : g_harq_check
    $error("HARQ combining is built with the TRX build only");
  end

`ifndef SYNTHESIS
  logic [                    NUM_CORES-1:0] prev_stage_free_r;
  logic [COLS_PER_BEAT*Z*9/8+OUT_TUSER_W:0] out_beat;

  assign out_beat = {o_out_tdata, o_out_tkeep, o_out_tlast, o_out_tuser};

  always_ff @(posedge i_clk) begin
    prev_stage_free_r <= stage_free;
  end

  a_load_one_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(load_valid));

  a_load_free_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|load_valid) && (load_beat == 2'd0) |-> (load_valid & ~prev_stage_free_r) == '0);

  a_stage_full_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~stage_free & core_idle) == '0);

  a_unload_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(unload_start));

  a_rob_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rob_alloc |-> rob_alloc_ready);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_tvalid && !i_out_tready |=> o_out_tvalid && $stable(
      out_beat
  ));

  a_reset_idle :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !(|o_llr_tready) && !o_out_tvalid && !o_enc_tready && !o_cw_tvalid && !o_pready);
`endif

endmodule
