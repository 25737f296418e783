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

  // SLOT RECORD
  logic [  NUM_PORTS-1:0]            granted;
  logic [  NUM_PORTS-1:0]            offer_free;
  logic [  NUM_PORTS-1:0]            write_oldest;
  logic [NUM_STREAMS-1:0]            waiting;
  logic [NUM_STREAMS-1:0]            head_oldest;
  logic                              free_popped;
  logic [NUM_STREAMS-1:0][OCC_W-1:0] held;

  assign granted = i_wr_valid & i_wr_ready;

  btn_lbuf_record #(
      .NUM_PORTS(NUM_PORTS),
      .SLOTS(SLOTS),
      .SEQ_W(SEQ_W)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_take(i_alloc_take),
      .i_alloc_slot(i_alloc_slot),
      .i_alloc_stream(i_alloc_stream),
      .i_wr_granted(granted),
      .i_wr_slot(i_wr_slot),
      .i_wr_word(i_wr_word),
      .i_wr_last(i_wr_last),
      .i_wr_desc(i_wr_desc),
      .i_head_pop(i_head_pop),
      .i_head_slot(i_head_slot),
      .i_head_desc(i_head_desc),
      .i_free(i_free),
      .i_free_slot(i_free_slot),
      .o_free(),
      .o_taken(),
      .o_queued(),
      .o_popped(),
      .o_owner(),
      .o_seq(),
      .o_next_word(),
      .o_desc(),
      .o_take_seq(),
      .o_done_seq(),
      .o_pop_seq(),
      .o_held(held),
      .o_held_taken(),
      .o_held_queued(),
      .o_offer_free(offer_free),
      .o_write_oldest(write_oldest),
      .o_waiting(waiting),
      .o_head_oldest(head_oldest),
      .o_free_popped(free_popped)
  );

  // ASSERTIONS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_offer_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid[port] |-> offer_free[port]);

    a_write_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[port] && !i_wr_ready[port] |=> i_wr_ready[port]);

    a_write_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[port] |-> write_oldest[port]);
  end

  if (NUM_PORTS == 2) begin : g_two_ports
    a_offer_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &i_alloc_valid |-> i_alloc_slot[0] != i_alloc_slot[1]);
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    a_head_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_valid[stream] == waiting[stream]);

    a_head_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid[stream] |-> head_oldest[stream]);

    a_held_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_occupancy[stream] == held[stream]);
  end

  a_free_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> free_popped);

endmodule
