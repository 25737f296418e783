// Slot ownership and per-stream order checks of the LLR buffer, bound in for simulation.
module btn_lbuf_sva
  import btn_pkg::*;
#(
    parameter  int NUM_PORTS = 1,
    parameter  int SLOTS     = 16,
    localparam int SLOT_W    = $clog2(SLOTS),
    localparam int OCC_W     = $clog2(SLOTS + 1)
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic        [  NUM_PORTS-1:0]             i_alloc_valid,
    input logic        [  NUM_PORTS-1:0][SLOT_W-1:0] i_alloc_slot,
    input logic        [  NUM_PORTS-1:0]             i_alloc_take,
    input logic        [  NUM_PORTS-1:0]             i_alloc_stream,
    input logic        [  NUM_PORTS-1:0]             i_wr_valid,
    input logic        [  NUM_PORTS-1:0]             i_wr_ready,
    input logic        [  NUM_PORTS-1:0][SLOT_W-1:0] i_wr_slot,
    input logic        [  NUM_PORTS-1:0][       2:0] i_wr_word,
    input logic        [  NUM_PORTS-1:0]             i_wr_last,
    input frame_desc_t [  NUM_PORTS-1:0]             i_wr_desc,
    input logic        [NUM_STREAMS-1:0]             i_head_valid,
    input logic        [NUM_STREAMS-1:0][SLOT_W-1:0] i_head_slot,
    input frame_desc_t [NUM_STREAMS-1:0]             i_head_desc,
    input logic        [NUM_STREAMS-1:0]             i_head_pop,
    input logic                                      i_free,
    input logic        [     SLOT_W-1:0]             i_free_slot,
    input logic        [NUM_STREAMS-1:0][ OCC_W-1:0] i_occupancy
);

  localparam int SEQ_W = 8;

  localparam logic [1:0] LIFE_FREE = 2'd0;
  localparam logic [1:0] LIFE_TAKEN = 2'd1;
  localparam logic [1:0] LIFE_QUEUED = 2'd2;
  localparam logic [1:0] LIFE_POPPED = 2'd3;

  // SLOT RECORD
  // Frames are numbered per stream at the slot take.
  logic        [      SLOTS-1:0][      1:0] life_r;
  logic        [      SLOTS-1:0]            owner_r;
  logic        [      SLOTS-1:0][SEQ_W-1:0] seq_r;
  logic        [      SLOTS-1:0][      2:0] next_word_r;
  frame_desc_t [      SLOTS-1:0]            desc_r;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] take_seq_r;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] done_seq_r;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] pop_seq_r;
  logic        [  NUM_PORTS-1:0]            granted;

  assign granted = i_wr_valid & i_wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      life_r     <= '0;
      take_seq_r <= '0;
      done_seq_r <= '0;
      pop_seq_r  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_alloc_take[port]) begin
          life_r[i_alloc_slot[port]]       <= LIFE_TAKEN;
          owner_r[i_alloc_slot[port]]      <= i_alloc_stream[port];
          seq_r[i_alloc_slot[port]]        <= take_seq_r[i_alloc_stream[port]];
          next_word_r[i_alloc_slot[port]]  <= '0;
          take_seq_r[i_alloc_stream[port]] <= take_seq_r[i_alloc_stream[port]] + 1'b1;
        end
        if (granted[port]) begin
          next_word_r[i_wr_slot[port]] <= i_wr_word[port] + 1'b1;
          if (i_wr_last[port]) begin
            life_r[i_wr_slot[port]] <= LIFE_QUEUED;
            desc_r[i_wr_slot[port]] <= i_wr_desc[port];
            done_seq_r[owner_r[i_wr_slot[port]]] <= done_seq_r[owner_r[i_wr_slot[port]]] + 1'b1;
          end
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (i_head_pop[s]) begin
          life_r[i_head_slot[s]] <= LIFE_POPPED;
          pop_seq_r[s]           <= pop_seq_r[s] + 1'b1;
        end
      end
      if (i_free) begin
        life_r[i_free_slot] <= LIFE_FREE;
      end
    end
  end

  logic [NUM_STREAMS-1:0][OCC_W-1:0] held;

  always_comb begin
    held = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (life_r[slot] != LIFE_FREE) begin
        held[owner_r[slot]] = held[owner_r[slot]] + 1'b1;
      end
    end
  end

  // ASSERTIONS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_offer_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid[port] |-> life_r[i_alloc_slot[port]] == LIFE_FREE);

    a_write_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[port] && !i_wr_ready[port] |=> i_wr_ready[port]);

    a_write_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[port] |-> (life_r[i_wr_slot[port]] == LIFE_TAKEN)
        && (owner_r[i_wr_slot[port]] == i_alloc_stream[port])
        && (seq_r[i_wr_slot[port]] == done_seq_r[i_alloc_stream[port]])
        && (i_wr_word[port] == next_word_r[i_wr_slot[port]]));
  end

  if (NUM_PORTS == 2) begin : g_two_ports
    a_offer_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &i_alloc_valid |-> i_alloc_slot[0] != i_alloc_slot[1]);
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    a_head_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid[stream] == (done_seq_r[stream] != pop_seq_r[stream]));

    a_head_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid[stream] |-> (life_r[i_head_slot[stream]] == LIFE_QUEUED)
        && (owner_r[i_head_slot[stream]] == 1'(stream))
        && (seq_r[i_head_slot[stream]] == pop_seq_r[stream])
        && (i_head_desc[stream] == desc_r[i_head_slot[stream]]));

    a_held_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_occupancy[stream] == held[stream]);
  end

  a_free_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> life_r[i_free_slot] == LIFE_POPPED);

endmodule
