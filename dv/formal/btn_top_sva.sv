// Frame order, bank, release, load stage and unload checks of the top level, bound in for simulation.
module btn_top_sva
  import btn_pkg::*;
#(
    parameter int NUM_PORTS = 1,
    parameter int NUM_CORES = 8,
    parameter int SLOTS = 4,
    parameter int LATENCY = UNLOAD_LATENCY,  // unload start to first beat at the ROB
    parameter int LBUF_SLOTS = 16,
    parameter int TUSER_W = TUSER_IN_W,  // LLR TUSER, wider in FH
    localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS),
    localparam int LBUF_EVEN_W = $clog2(LBUF_SLOTS * 3)
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic           [NUM_STREAMS-1:0]              i_ref_inc,
    input logic           [NUM_STREAMS-1:0]              i_ref_inc_bank,
    input logic           [  NUM_PORTS-1:0][TUSER_W-1:0] i_llr_tuser,
    input logic                                          i_rob_alloc,
    input rob_alloc_t                                    i_rob_alloc_info,
    input logic           [      TAG_W-1:0]              i_rob_alloc_tag,
    input logic                                          i_lbuf_read_en,
    input logic           [LBUF_EVEN_W-1:0]              i_lbuf_read_addr,
    input logic                                          i_lbuf_free,
    input logic           [LBUF_SLOT_W-1:0]              i_lbuf_free_slot,
    input logic                                          i_row_rd_en,
    input logic                                          i_row_rd_bank,
    input logic           [  NUM_CORES-1:0]              i_core_park,
    input logic           [  NUM_CORES-1:0]              i_stage_free,
    input logic           [  NUM_CORES-1:0][  SLOTS-1:0] i_slot_free,
    input logic           [NUM_STREAMS-1:0]              i_core_wait,
    input logic           [  NUM_CORES-1:0]              i_load_valid,
    input logic           [            1:0]              i_load_beat,
    input logic           [  NUM_CORES-1:0]              i_unload_start,
    input logic           [  NUM_CORES-1:0]              i_unload_valid,
    input logic           [  NUM_CORES-1:0][        1:0] i_unload_beat,
    input core_status_t   [  NUM_CORES-1:0]              i_unload_status,
    input logic                                          i_ref_dec,
    input logic                                          i_ref_dec_bank,
    input logic                                          i_out_tvalid,
    input logic                                          i_out_tready,
    input logic                                          i_out_tlast,
    input egress_status_t                                i_out_tuser
);

  localparam int RECORDS = 128;  // above lbuf slots plus ROB entries
  localparam int PTR_W = $clog2(RECORDS);
  localparam int TAGS = 1 << TAG_W;

  // FRAME RECORDS PER STREAM
  // Written at header acceptance, read at ROB allocation and at the egress.
  logic [NUM_STREAMS-1:0][RECORDS-1:0][ENTRY_W-1:0] record_entry_r;
  logic [NUM_STREAMS-1:0][RECORDS-1:0]              record_bank_r;
  logic [NUM_STREAMS-1:0][  PTR_W-1:0]              accept_ptr_r;
  logic [NUM_STREAMS-1:0][  PTR_W-1:0]              alloc_ptr_r;
  logic [NUM_STREAMS-1:0][  PTR_W-1:0]              out_ptr_r;
  logic                                             alloc_stream;
  logic                                             out_stream;
  logic                                             out_end;

  assign alloc_stream = i_rob_alloc_info.stream;
  assign out_stream   = i_out_tuser.stream;
  assign out_end      = i_out_tvalid && i_out_tready && i_out_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_ptr_r <= '0;
      alloc_ptr_r  <= '0;
      out_ptr_r    <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (i_ref_inc[s] && (s < NUM_PORTS)) begin
          record_entry_r[s][accept_ptr_r[s]] <= i_llr_tuser[s][ENTRY_W-1:0];
          record_bank_r[s][accept_ptr_r[s]]  <= i_ref_inc_bank[s];
          accept_ptr_r[s]                    <= accept_ptr_r[s] + 1'b1;
        end
      end
      if (i_rob_alloc) begin
        alloc_ptr_r[alloc_stream] <= alloc_ptr_r[alloc_stream] + 1'b1;
      end
      if (out_end) begin
        out_ptr_r[out_stream] <= out_ptr_r[out_stream] + 1'b1;
      end
    end
  end

  // BANK OF EACH ROB ENTRY
  logic [ TAGS-1:0] tag_bank_r;
  logic             alloc_bank_r;
  logic [      2:0] read_due_r;
  logic             complete;
  logic [TAG_W-1:0] complete_tag;
  logic             release_due_r;
  logic             release_bank_r;

  always_comb begin
    complete = 1'b0;
    complete_tag = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (i_unload_valid[c] && (i_unload_beat[c] == 2'(UNLOAD_BEATS - 1))) begin
        complete = 1'b1;
        complete_tag = i_unload_status[c].tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_due_r    <= '0;
      release_due_r <= 1'b0;
    end else begin
      read_due_r    <= {read_due_r[1:0], i_rob_alloc};
      release_due_r <= complete;
    end
    if (i_rob_alloc) begin
      tag_bank_r[i_rob_alloc_tag] <= i_rob_alloc_info.bank;
      alloc_bank_r                <= i_rob_alloc_info.bank;
    end
    release_bank_r <= tag_bank_r[complete_tag];
  end

  // LLR BUFFER RELEASE
  // The buffer's even bank holds words 0, 2 and 4 of a slot at slot * 3 to
  // slot * 3 + 2, so a registered read of that bank at slot * 3 + 2 is the
  // read of the frame's last word.
  logic                   last_word_read;
  logic [LBUF_SLOT_W-1:0] last_word_slot;

  assign last_word_read = i_lbuf_read_en && (32'(i_lbuf_read_addr) % 3 == 2);
  assign last_word_slot = LBUF_SLOT_W'(32'(i_lbuf_read_addr) / 3);

  // LOAD STAGES
  // A core's stage counts as loaded from its first beat until its stage flag
  // falls.
  logic [NUM_CORES-1:0] first_beat;
  logic [NUM_CORES-1:0] loaded_r;
  logic [NUM_CORES-1:0] prev_stage_free_r;
  logic                 prev_no_room_r;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      first_beat[c] = i_load_valid[c] && (i_load_beat == 2'd0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
    end else begin
      loaded_r <= (loaded_r | first_beat) & i_stage_free;
    end
    prev_stage_free_r <= i_stage_free;
    prev_no_room_r    <= 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!i_core_park[c] && (i_stage_free[c] || (i_slot_free[c] != '0))) begin
        prev_no_room_r <= 1'b0;
      end
    end
  end

  // UNLOAD SCHEDULE
  logic [LATENCY+UNLOAD_BEATS-1:0][NUM_CORES-1:0] start_age_r;
  logic [   UNLOAD_BEATS-1:0][NUM_CORES-1:0] beat_at;
  logic [   UNLOAD_BEATS-1:0][NUM_CORES-1:0] beat_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_age_r <= '0;
    end else begin
      start_age_r <= {start_age_r[LATENCY+UNLOAD_BEATS-2:0], i_unload_start};
    end
  end

  always_comb begin
    for (int b = 0; b < UNLOAD_BEATS; b++) begin
      beat_due[b] = start_age_r[LATENCY+b-1];
      for (int c = 0; c < NUM_CORES; c++) begin
        beat_at[b][c] = i_unload_valid[c] && (i_unload_beat[c] == 2'(b));
      end
    end
  end

  // ASSERTIONS
  a_load_free_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (first_beat & ~(prev_stage_free_r & ~loaded_r)) == '0);

  // Only TRX, where no reserve holds a core back, is checked from the ports.
  a_wait_no_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (NUM_PORTS == 1) && i_core_wait[0] |-> prev_no_room_r);

  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_unload_start));

  a_beats_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_at == beat_due);

  a_alloc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rob_alloc |-> (alloc_ptr_r[alloc_stream] != accept_ptr_r[alloc_stream])
      && (i_rob_alloc_info.entry == record_entry_r[alloc_stream][alloc_ptr_r[alloc_stream]])
      && (i_rob_alloc_info.bank == record_bank_r[alloc_stream][alloc_ptr_r[alloc_stream]]));

  a_free_last_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lbuf_free == last_word_read && (!i_lbuf_free || (i_lbuf_free_slot == last_word_slot)));

  a_row_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (read_due_r != '0) |-> i_row_rd_en && (i_row_rd_bank == alloc_bank_r));

  a_release_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_dec == release_due_r && (!release_due_r || (i_ref_dec_bank == release_bank_r)));

  a_egress_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_out_tvalid |-> (out_ptr_r[out_stream] != alloc_ptr_r[out_stream])
      && (i_out_tuser.entry == record_entry_r[out_stream][out_ptr_r[out_stream]]));

endmodule
