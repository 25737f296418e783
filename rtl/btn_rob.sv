// Reorder buffer: per-stream in-order delivery of decoded frames to the egress.
module btn_rob
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int BUILD = BUILD_TRX,
    parameter int NUM_CORES = 8,
    parameter int DEPTH = 72,
    parameter int LATENCY = UNLOAD_LATENCY,  // unload start to first beat, here
    parameter bit HARQ = 1'b0,
    localparam int OCC_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION AT DISPATCH
    output logic                   o_alloc_ready,
    output logic       [TAG_W-1:0] o_alloc_tag,
    input  logic                   i_alloc,
    input  rob_alloc_t             i_alloc_info,

    // COMPLETION FROM THE CORES
    input  logic         [NUM_CORES-1:0]                      i_done,
    output logic         [NUM_CORES-1:0]                      o_unload_start,
    input  logic         [NUM_CORES-1:0]                      i_unload_valid,
    input  logic         [NUM_CORES-1:0][                1:0] i_unload_beat,
    input  logic         [NUM_CORES-1:0][COLS_PER_BEAT*Z-1:0] i_unload_data,
    input  core_status_t [NUM_CORES-1:0]                      i_unload_status,

    // BANK REFERENCE RELEASE
    output logic o_ref_dec,
    output logic o_ref_bank,

    // EGRESS
    output logic                                   o_out_tvalid,
    input  logic                                   i_out_tready,
    output logic           [  COLS_PER_BEAT*Z-1:0] o_out_tdata,
    output logic           [COLS_PER_BEAT*Z/8-1:0] o_out_tkeep,
    output logic                                   o_out_tlast,
    output egress_status_t                         o_out_tuser,
    output harq_status_t                           o_out_harq,

    // OCCUPANCY
    output logic [      OCC_W-1:0]            o_occupancy,
    output logic [      OCC_W-1:0]            o_occupancy_peak,
    output logic [NUM_STREAMS-1:0][OCC_W-1:0] o_stream_occupancy
);

  localparam int BEAT_W = COLS_PER_BEAT * Z;
  localparam int BEAT_SHIFT = $clog2(BEAT_W);
  localparam int KEEP_W = BEAT_W / 8;
  localparam int KEEP_CNT_W = $clog2(KEEP_W + 1);
  localparam int IDX_W = $clog2(DEPTH);  // entry and buffer numbers
  localparam int BUF_W = IDX_W;
  localparam int BASE_W = BEAT_W + KEEP_W + 1 + TUSER_OUT_W + IDX_W + BUF_W;
  localparam int OUT_W = BASE_W + (HARQ ? HARQ_STATUS_W : 0);  // HARQ status on top

  // FREE LISTS
  logic             entry_free;
  logic [IDX_W-1:0] entry_free_id;
  logic [IDX_W-1:0] alloc_id;
  logic             buf_valid;
  logic [BUF_W-1:0] buf_id;
  logic             buf_take;
  logic             buf_free;
  logic [BUF_W-1:0] buf_free_id;
  logic [OCC_W-1:0] entry_count;
  logic [OCC_W-1:0] buf_count;

  btn_rob_free #(
      .DEPTH(DEPTH),
      .ID_W (IDX_W)
  ) u_entry_free (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_valid  (o_alloc_ready),
      .o_id     (alloc_id),
      .i_pop    (i_alloc),
      .i_push   (entry_free),
      .i_push_id(entry_free_id),
      .o_count  (entry_count)
  );

  assign o_alloc_tag = TAG_W'(alloc_id);

  // Results land in a buffer taken at unload start, because the entry
  // number only arrives with the last beat.
  btn_rob_free #(
      .DEPTH(DEPTH),
      .ID_W (BUF_W)
  ) u_buf_free (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_valid  (buf_valid),
      .o_id     (buf_id),
      .i_pop    (buf_take),
      .i_push   (buf_free),
      .i_push_id(buf_free_id),
      .o_count  (buf_count)
  );

  // COMPLETION
  logic         [UNLOAD_BEATS-1:0]             wr_en;
  logic         [UNLOAD_BEATS-1:0][ BUF_W-1:0] wr_buf;
  logic         [UNLOAD_BEATS-1:0][BEAT_W-1:0] wr_data;
  logic                                        complete;
  logic         [       BUF_W-1:0]             complete_buf;
  core_status_t                                complete_status;
  logic         [       IDX_W-1:0]             complete_tag;

  btn_rob_unload #(
      .Z        (Z),
      .NUM_CORES(NUM_CORES),
      .BUF_W    (BUF_W),
      .LATENCY  (LATENCY)
  ) u_unload (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_done           (i_done),
      .o_unload_start   (o_unload_start),
      .i_unload_valid   (i_unload_valid),
      .i_unload_beat    (i_unload_beat),
      .i_unload_data    (i_unload_data),
      .i_unload_status  (i_unload_status),
      .i_buf_valid      (buf_valid),
      .i_buf_id         (buf_id),
      .o_buf_take       (buf_take),
      .o_wr_en          (wr_en),
      .o_wr_buf         (wr_buf),
      .o_wr_data        (wr_data),
      .o_complete       (complete),
      .o_complete_buf   (complete_buf),
      .o_complete_status(complete_status)
  );

  assign complete_tag = complete_status.tag[IDX_W-1:0];

  // RESULT RAMS, one per beat
  logic [UNLOAD_BEATS-1:0]             rd_en;
  logic [       BUF_W-1:0]             rd_buf;
  logic [UNLOAD_BEATS-1:0][BEAT_W-1:0] rd_data;

  for (genvar b = 0; b < UNLOAD_BEATS; b++) begin : g_ram
    btn_ram_1r1w #(
        .WIDTH(BEAT_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (wr_en[b]),
        .i_wr_addr(wr_buf[b]),
        .i_wr_data(wr_data[b]),
        .i_rd_en  (rd_en[b]),
        .i_rd_addr(rd_buf),
        .o_rd_data(rd_data[b])
    );
  end

  // ENTRY INFORMATION
  logic                                          alloc_stream;
  logic         [BEAT_SHIFT-1:0]                 alloc_low_bits;
  logic         [    FLIP_W-1:0]                 alloc_bits_m1;
  logic         [           1:0]                 alloc_last_beat;
  logic         [KEEP_CNT_W-1:0]                 alloc_keep;
  logic         [     DEPTH-1:0]                 info_stream_r;
  logic         [     DEPTH-1:0][   ENTRY_W-1:0] info_mcs_r;
  logic         [     DEPTH-1:0]                 info_bank_r;
  logic         [     DEPTH-1:0]                 info_len_err_r;
  logic         [     DEPTH-1:0][           1:0] info_last_beat_r;
  logic         [     DEPTH-1:0][KEEP_CNT_W-1:0] info_keep_r;
  logic         [     DEPTH-1:0]                 done_r;
  core_status_t [     DEPTH-1:0]                 status_r;
  logic         [     DEPTH-1:0][     BUF_W-1:0] buf_r;
  logic                                          ref_dec_r;
  logic                                          ref_bank_r;

  // BEAT COUNT AND LAST TKEEP
  // A last beat that ends inside a byte keeps that byte.
  always_comb begin
    alloc_stream    = (BUILD == BUILD_RX2) ? i_alloc_info.stream : 1'b0;
    alloc_bits_m1   = i_alloc_info.out_bits - 1'b1;
    alloc_last_beat = 2'(alloc_bits_m1 >> BEAT_SHIFT);
    alloc_low_bits  = alloc_bits_m1[BEAT_SHIFT-1:0];
    alloc_keep      = KEEP_CNT_W'(({1'b0, alloc_low_bits} + (BEAT_SHIFT + 1)'(8)) >> 3);
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      info_stream_r[alloc_id]    <= alloc_stream;
      info_mcs_r[alloc_id]       <= i_alloc_info.entry;
      info_bank_r[alloc_id]      <= i_alloc_info.bank;
      info_len_err_r[alloc_id]   <= i_alloc_info.len_err;
      info_last_beat_r[alloc_id] <= alloc_last_beat;
      info_keep_r[alloc_id]      <= alloc_keep;
    end
    if (complete) begin
      status_r[complete_tag] <= complete_status;
      buf_r[complete_tag]    <= complete_buf;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= '0;
      ref_dec_r  <= 1'b0;
      ref_bank_r <= 1'b0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (i_alloc && (alloc_id == IDX_W'(e))) begin
          done_r[e] <= 1'b0;
        end else if (complete && (complete_tag == IDX_W'(e))) begin
          done_r[e] <= 1'b1;
        end
      end
      ref_dec_r <= complete;
      if (complete) begin
        ref_bank_r <= info_bank_r[complete_tag];
      end
    end
  end

  assign o_ref_dec  = ref_dec_r;
  assign o_ref_bank = ref_bank_r;

  // STREAM LISTS
  // Each stream links its entries in dispatch order. The head moves on when
  // its frame is chosen, and the entry itself is freed at its last beat. A
  // frame chosen but not yet read can be put back at the head of its list.
  logic [      DEPTH-1:0][IDX_W-1:0] next_r;
  logic [NUM_STREAMS-1:0][IDX_W-1:0] list_head_r;
  logic [NUM_STREAMS-1:0][IDX_W-1:0] list_tail_r;
  logic [NUM_STREAMS-1:0][OCC_W-1:0] list_count_r;
  logic [NUM_STREAMS-1:0]            list_alloc;
  logic [NUM_STREAMS-1:0]            advance;
  logic [NUM_STREAMS-1:0]            restore;
  logic [NUM_STREAMS-1:0]            link_tail;
  logic [NUM_STREAMS-1:0][OCC_W-1:0] count_left;

  logic                              cur_valid_r;
  logic                              cur_fresh_r;  // chosen, no beat read yet
  logic [      IDX_W-1:0]            cur_entry_r;
  logic                              last_out_r;  // stream of the current frame

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      list_alloc[s] = i_alloc && (alloc_stream == 1'(s));
      count_left[s] = list_count_r[s] - OCC_W'(advance[s]) + OCC_W'(restore[s]);
      link_tail[s] = (list_count_r[s] != '0) ||
          (cur_valid_r && cur_fresh_r && (last_out_r == 1'(s)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_head_r  <= '0;
      list_tail_r  <= '0;
      list_count_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (restore[s]) begin
          list_head_r[s] <= cur_entry_r;
        end else if (list_alloc[s] && (count_left[s] == '0)) begin
          list_head_r[s] <= alloc_id;
        end else if (advance[s]) begin
          list_head_r[s] <= next_r[list_head_r[s]];
        end
        if (list_alloc[s]) begin
          list_tail_r[s] <= alloc_id;
        end
        list_count_r[s] <= count_left[s] + OCC_W'(list_alloc[s]);
      end
    end
  end

  // The tail is linked even while its list is empty when it is the fresh
  // frame, because a put-back makes it the head again.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (list_alloc[s] && link_tail[s]) begin
        next_r[list_tail_r[s]] <= alloc_id;
      end
    end
  end

  // DELIVERY CHOICE
  // A choice stays open until the frame's first beat is read, and that read
  // waits for a cycle in which the egress path is empty or the output moves.
  // A frame of the other stream that becomes ready before then replaces a
  // frame that would repeat the previous frame's stream. The read register
  // counts as part of the path, because a one-beat frame read into an empty
  // output would otherwise let the next frame's read follow at once.
  logic [NUM_STREAMS-1:0] head_ok;
  logic                   pick;
  logic                   prev_out_r;  // stream of the frame before the current one
  logic                   choose;
  logic                   swap;
  logic                   load;
  logic [      IDX_W-1:0] pick_entry;
  logic                   issue;
  logic                   cur_end;
  logic                   issue_ok;
  logic                   out_moving;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      head_ok[s] = (list_count_r[s] != '0) && done_r[list_head_r[s]];
    end
    if (BUILD != BUILD_RX2) begin
      head_ok[1] = 1'b0;
    end
    if (head_ok[0] && head_ok[1]) begin
      pick = ~last_out_r;
    end else begin
      pick = head_ok[1];
    end
    pick_entry = list_head_r[pick];
  end

  // READ SEQUENCE
  logic           [     BUF_W-1:0] cur_buf_r;
  logic           [           1:0] cur_beat_r;
  logic           [           1:0] cur_last_beat_r;
  logic           [KEEP_CNT_W-1:0] cur_keep_r;
  egress_status_t                  cur_user_r;
  egress_status_t                  pick_user;

  assign issue = cur_valid_r & issue_ok & (~cur_fresh_r | out_moving);
  assign cur_end = issue & (cur_beat_r == cur_last_beat_r);
  assign choose = (|head_ok) & (~cur_valid_r | cur_end);
  assign swap = cur_valid_r & cur_fresh_r & ~issue & (last_out_r == prev_out_r) & head_ok[~last_out_r];
  assign load = choose | swap;

  always_comb begin
    advance = '0;
    restore = '0;
    advance[pick] = load;
    restore[last_out_r] = swap;
  end

  always_comb begin
    pick_user            = '0;
    pick_user.len_err    = info_len_err_r[pick_entry];
    pick_user.gov_cut    = status_r[pick_entry].gov_cut;
    pick_user.parity_ok  = status_r[pick_entry].parity_ok;
    pick_user.iterations = status_r[pick_entry].iterations;
    pick_user.flips      = status_r[pick_entry].flips;
    pick_user.entry      = info_mcs_r[pick_entry];
    pick_user.stream     = info_stream_r[pick_entry];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_fresh_r <= 1'b0;
      cur_beat_r  <= '0;
      last_out_r  <= 1'b1;
      prev_out_r  <= 1'b1;
    end else begin
      if (load) begin
        cur_valid_r <= 1'b1;
        cur_fresh_r <= 1'b1;
        cur_beat_r  <= '0;
        last_out_r  <= pick;
        if (choose) begin
          prev_out_r <= last_out_r;
        end
      end else if (cur_end) begin
        cur_valid_r <= 1'b0;
      end else if (issue) begin
        cur_fresh_r <= 1'b0;
        cur_beat_r  <= cur_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_entry_r     <= pick_entry;
      cur_buf_r       <= buf_r[pick_entry];
      cur_last_beat_r <= info_last_beat_r[pick_entry];
      cur_keep_r      <= info_keep_r[pick_entry];
      cur_user_r      <= pick_user;
    end
  end

  always_comb begin
    for (int b = 0; b < UNLOAD_BEATS; b++) begin
      rd_en[b] = issue && (cur_beat_r == 2'(b));
    end
  end

  assign rd_buf = cur_buf_r;

  // READ RETURN
  logic                        side_valid_r;
  logic           [       1:0] side_beat_r;
  logic           [KEEP_W-1:0] side_keep_r;
  logic                        side_last_r;
  egress_status_t              side_user_r;
  logic           [ IDX_W-1:0] side_entry_r;
  logic           [ BUF_W-1:0] side_buf_r;
  logic           [KEEP_W-1:0] issue_keep;

  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      issue_keep[i] = (cur_beat_r != cur_last_beat_r) || (i < int'(cur_keep_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= 1'b0;
    end else begin
      side_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      side_beat_r  <= cur_beat_r;
      side_keep_r  <= issue_keep;
      side_last_r  <= (cur_beat_r == cur_last_beat_r);
      side_user_r  <= cur_user_r;
      side_entry_r <= cur_entry_r;
      side_buf_r   <= cur_buf_r;
    end
  end

  // EGRESS BUFFER
  logic [OUT_W-1:0] out_in;
  logic [OUT_W-1:0] out_word;
  logic             out_valid;
  logic             out_pop;
  logic [IDX_W-1:0] out_entry;
  logic [BUF_W-1:0] out_buf;

  assign out_in[BASE_W-1:0] = {
    rd_data[side_beat_r], side_keep_r, side_last_r, side_user_r, side_entry_r, side_buf_r
  };

  btn_rob_out #(
      .WIDTH(OUT_W)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (side_valid_r),
      .i_data    (out_in),
      .o_issue_ok(issue_ok),
      .o_valid   (out_valid),
      .i_ready   (i_out_tready),
      .o_data    (out_word)
  );

  // The sink sees no valid beat in the first cycle of a reset, before the
  // synchronous clear has reached the buffer.
  assign o_out_tvalid = out_valid & i_rst_n;
  assign {o_out_tdata, o_out_tkeep, o_out_tlast, o_out_tuser, out_entry, out_buf} = out_word[BASE_W-1:0];
  assign out_pop = out_valid & i_out_tready;
  assign out_moving = ~(out_valid | side_valid_r) | i_out_tready;

  // HARQ STATUS
  // The status takes the path of the egress status, from the entry through
  // the read sequence and the read return into the egress buffer.
  if (HARQ) begin : g_harq
    harq_status_t [DEPTH-1:0] info_harq_r;
    harq_status_t             cur_harq_r;
    harq_status_t             side_harq_r;

    always_ff @(posedge i_clk) begin
      if (i_alloc) begin
        info_harq_r[alloc_id] <= i_alloc_info.harq;
      end
      if (load) begin
        cur_harq_r <= info_harq_r[pick_entry];
      end
      if (issue) begin
        side_harq_r <= cur_harq_r;
      end
    end

    assign out_in[OUT_W-1:BASE_W] = side_harq_r;
    assign o_out_harq = out_word[OUT_W-1:BASE_W];
  end else begin : g_no_harq
    harq_status_t unused_alloc_harq;

    assign unused_alloc_harq = i_alloc_info.harq;
    assign o_out_harq = '0;
  end

  assign entry_free = out_pop & o_out_tlast;
  assign entry_free_id = out_entry;
  assign buf_free = entry_free;
  assign buf_free_id = out_buf;

  // OCCUPANCY
  logic [OCC_W-1:0] occ_r;
  logic [OCC_W-1:0] occ_nxt;
  logic [OCC_W-1:0] peak_r;

  always_comb begin
    occ_nxt = occ_r;
    if (i_alloc && !entry_free) begin
      occ_nxt = occ_r + 1'b1;
    end else if (entry_free && !i_alloc) begin
      occ_nxt = occ_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r  <= '0;
      peak_r <= '0;
    end else begin
      occ_r <= occ_nxt;
      if (occ_nxt > peak_r) begin
        peak_r <= occ_nxt;
      end
    end
  end

  assign o_occupancy      = occ_r;
  assign o_occupancy_peak = peak_r;

  // Entries held per stream
  logic [NUM_STREAMS-1:0][OCC_W-1:0] stream_occ_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_occ_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        stream_occ_r[s] <= stream_occ_r[s] + OCC_W'(list_alloc[s])
            - OCC_W'(entry_free && (o_out_tuser.stream == 1'(s)));
      end
    end
  end

  assign o_stream_occupancy = stream_occ_r;

  // ASSERTIONS
  if ((1 << BEAT_SHIFT) != BEAT_W || DEPTH < 2 || DEPTH > (1 << TAG_W)) begin : g_size_check
    $error("Z must be a power of two and DEPTH must be 2 or more and fit the tag");
  end

`ifndef SYNTHESIS
  logic [                  DEPTH-1:0]       in_use_r;
  logic [            NUM_STREAMS-1:0][31:0] seq_in_r;
  logic [            NUM_STREAMS-1:0][31:0] seq_out_r;
  logic [                  DEPTH-1:0][31:0] entry_seq_r;
  logic                                     out_stream;

  logic                                     out_stall_r;
  logic [BEAT_W+KEEP_W+TUSER_OUT_W:0]       out_beat;
  logic [BEAT_W+KEEP_W+TUSER_OUT_W:0]       out_stall_beat_r;

  assign out_stream = o_out_tuser.stream;
  assign out_beat   = {o_out_tdata, o_out_tkeep, o_out_tlast, o_out_tuser};

  always_ff @(posedge i_clk) begin
    out_stall_r      <= o_out_tvalid & ~i_out_tready;
    out_stall_beat_r <= out_beat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r  <= '0;
      seq_in_r  <= '0;
      seq_out_r <= '0;
    end else begin
      if (i_alloc) begin
        in_use_r[alloc_id]    <= 1'b1;
        entry_seq_r[alloc_id] <= seq_in_r[alloc_stream];
        seq_in_r[alloc_stream]   <= seq_in_r[alloc_stream] + 1;
      end
      if (entry_free) begin
        in_use_r[entry_free_id] <= 1'b0;
        seq_out_r[out_stream]   <= seq_out_r[out_stream] + 1;
      end
    end
  end

  a_out_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_out_tvalid);
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_stall_r |-> o_out_tvalid && (out_beat == out_stall_beat_r));
  if (HARQ) begin : g_harq_checks
    harq_status_t out_stall_harq_r;

    always_ff @(posedge i_clk) begin
      out_stall_harq_r <= o_out_harq;
    end

    a_out_harq_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall_r |-> o_out_harq == out_stall_harq_r);
  end
  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_ready);
  a_alloc_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !in_use_r[alloc_id]);
  a_alloc_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> (i_alloc_info.out_bits != '0) &&
      (32'(i_alloc_info.out_bits) <= UNLOAD_BEATS * BEAT_W));
  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entry_free |-> in_use_r[entry_free_id] && done_r[entry_free_id]);
  a_complete_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    complete |-> in_use_r[complete_tag] && !done_r[complete_tag]);
  a_ref_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    complete |-> !(i_alloc && (alloc_id == complete_tag)));
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entry_free |-> (entry_seq_r[entry_free_id] == seq_out_r[out_stream]));
  a_trx_stream0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (BUILD != BUILD_RX2) && o_out_tvalid |-> !o_out_tuser.stream);
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(occ_r) + 32'(entry_count) == DEPTH) && (32'(buf_count) >= 32'(entry_count)));
  a_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peak_r >= occ_r);
  a_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(list_count_r[0]) + 32'(list_count_r[1]) <= 32'(occ_r));
  a_choose_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> done_r[pick_entry] && in_use_r[pick_entry]);
  a_swap_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |-> pick != last_out_r);
  a_restore_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap |-> in_use_r[cur_entry_r] && done_r[cur_entry_r]);
  a_complete_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    complete |-> 32'(complete_status.tag) < DEPTH);
  a_stream_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(stream_occ_r[0]) + 32'(stream_occ_r[1]) == 32'(occ_r));
  a_list_within_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_count_r[0] <= stream_occ_r[0] && list_count_r[1] <= stream_occ_r[1]);
`endif

endmodule
