// Life, owner and take order of every LLR buffer slot, kept for the buffer checks.
module btn_lbuf_record
  import btn_pkg::*;
#(
    parameter  int NUM_PORTS = 1,
    parameter  int SLOTS     = 16,
    parameter  int SEQ_W     = 8,
    localparam int SLOT_W    = $clog2(SLOTS),
    localparam int OCC_W     = $clog2(SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // BUFFER EVENTS
    input logic        [  NUM_PORTS-1:0]             i_alloc_take,
    input logic        [  NUM_PORTS-1:0][SLOT_W-1:0] i_alloc_slot,
    input logic        [  NUM_PORTS-1:0]             i_alloc_stream,
    input logic        [  NUM_PORTS-1:0]             i_wr_granted,
    input logic        [  NUM_PORTS-1:0][SLOT_W-1:0] i_wr_slot,
    input logic        [  NUM_PORTS-1:0][       2:0] i_wr_word,
    input logic        [  NUM_PORTS-1:0]             i_wr_last,
    input frame_desc_t [  NUM_PORTS-1:0]             i_wr_desc,
    input logic        [NUM_STREAMS-1:0]             i_head_pop,
    input logic        [NUM_STREAMS-1:0][SLOT_W-1:0] i_head_slot,
    input frame_desc_t [NUM_STREAMS-1:0]             i_head_desc,
    input logic                                      i_free,
    input logic        [     SLOT_W-1:0]             i_free_slot,

    // SLOT STATE
    output logic        [SLOTS-1:0]            o_free,
    output logic        [SLOTS-1:0]            o_taken,      // taken, not all words written
    output logic        [SLOTS-1:0]            o_queued,     // complete, waiting for a pop
    output logic        [SLOTS-1:0]            o_popped,     // popped, not yet freed
    output logic        [SLOTS-1:0]            o_owner,
    output logic        [SLOTS-1:0][SEQ_W-1:0] o_seq,
    output logic        [SLOTS-1:0][      2:0] o_next_word,
    output frame_desc_t [SLOTS-1:0]            o_desc,

    // STREAM COUNTS
    output logic [NUM_STREAMS-1:0][SEQ_W-1:0] o_take_seq,
    output logic [NUM_STREAMS-1:0][SEQ_W-1:0] o_done_seq,
    output logic [NUM_STREAMS-1:0][SEQ_W-1:0] o_pop_seq,
    output logic [NUM_STREAMS-1:0][OCC_W-1:0] o_held,
    output logic [NUM_STREAMS-1:0][OCC_W-1:0] o_held_taken,
    output logic [NUM_STREAMS-1:0][OCC_W-1:0] o_held_queued,

    // RULES OF THE BUFFER PORTS
    output logic [  NUM_PORTS-1:0] o_offer_free,    // the offered slot is free
    output logic [  NUM_PORTS-1:0] o_write_oldest,  // next word of the oldest open frame
    output logic [NUM_STREAMS-1:0] o_waiting,       // a complete frame waits for its pop
    output logic [NUM_STREAMS-1:0] o_head_oldest,   // the head is the oldest complete frame
    output logic                   o_free_popped    // the slot to free is popped
);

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
        if (i_wr_granted[port]) begin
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

  // SLOTS HELD PER STREAM
  always_comb begin
    o_held        = '0;
    o_held_taken  = '0;
    o_held_queued = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_free[slot]   = life_r[slot] == LIFE_FREE;
      o_taken[slot]  = life_r[slot] == LIFE_TAKEN;
      o_queued[slot] = life_r[slot] == LIFE_QUEUED;
      o_popped[slot] = life_r[slot] == LIFE_POPPED;
      if (!o_free[slot]) begin
        o_held[owner_r[slot]] = o_held[owner_r[slot]] + 1'b1;
      end
      if (o_taken[slot]) begin
        o_held_taken[owner_r[slot]] = o_held_taken[owner_r[slot]] + 1'b1;
      end
      if (o_queued[slot]) begin
        o_held_queued[owner_r[slot]] = o_held_queued[owner_r[slot]] + 1'b1;
      end
    end
  end

  // RULES
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_offer_free[port] = o_free[i_alloc_slot[port]];
      o_write_oldest[port] = o_taken[i_wr_slot[port]]
          && (owner_r[i_wr_slot[port]] == i_alloc_stream[port])
          && (seq_r[i_wr_slot[port]] == done_seq_r[i_alloc_stream[port]])
          && (i_wr_word[port] == next_word_r[i_wr_slot[port]]);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_waiting[s] = done_seq_r[s] != pop_seq_r[s];
      o_head_oldest[s] = o_queued[i_head_slot[s]] && (owner_r[i_head_slot[s]] == 1'(s))
          && (seq_r[i_head_slot[s]] == pop_seq_r[s]) && (i_head_desc[s] == desc_r[i_head_slot[s]]);
    end
    o_free_popped = o_popped[i_free_slot];
  end

  assign o_owner     = owner_r;
  assign o_seq       = seq_r;
  assign o_next_word = next_word_r;
  assign o_desc      = desc_r;
  assign o_take_seq  = take_seq_r;
  assign o_done_seq  = done_seq_r;
  assign o_pop_seq   = pop_seq_r;

endmodule
