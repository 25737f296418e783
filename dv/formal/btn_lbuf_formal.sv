// LLR buffer between free ingress ports and a free dispatcher, for the order and slot ownership proofs.
module btn_lbuf_formal
  import btn_pkg::*;
#(
    parameter  int BUILD     = BUILD_RX2,
    parameter  int Z         = 4,
    parameter  int SLOTS     = 4,
    localparam int NUM_PORTS = (BUILD == BUILD_RX2) ? 2 : 1,
    localparam int SLOT_W    = $clog2(SLOTS),
    localparam int OCC_W     = $clog2(SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE INGRESS PORTS
    input logic        [  NUM_PORTS-1:0]             i_alloc_take,
    input logic        [NUM_STREAMS-1:0][ OCC_W-1:0] i_rsv,
    input logic        [NUM_STREAMS-1:0]             i_slot_wait,
    input logic        [  NUM_PORTS-1:0]             i_wr_valid,
    input logic        [  NUM_PORTS-1:0][SLOT_W-1:0] i_wr_slot,
    input logic        [  NUM_PORTS-1:0][       2:0] i_wr_word,
    input frame_desc_t [  NUM_PORTS-1:0]             i_wr_desc,

    // FREE DISPATCHER
    input logic                   i_rd_en,
    input logic [     SLOT_W-1:0] i_rd_slot,
    input logic [            1:0] i_rd_pair,
    input logic [NUM_STREAMS-1:0] i_head_pop,
    input logic                   i_free,
    input logic [     SLOT_W-1:0] i_free_slot
);

  localparam int SEQ_W = 4;
  localparam int DESC_W = $bits(frame_desc_t);

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // DEVICE UNDER PROOF
  logic        [  NUM_PORTS-1:0]             alloc_valid;
  logic        [  NUM_PORTS-1:0][SLOT_W-1:0] alloc_slot;
  logic        [  NUM_PORTS-1:0]             alloc_stream;
  logic        [  NUM_PORTS-1:0]             wr_ready;
  logic        [  NUM_PORTS-1:0]             wr_last;
  logic        [NUM_STREAMS-1:0]             head_valid;
  logic        [NUM_STREAMS-1:0][SLOT_W-1:0] head_slot;
  frame_desc_t [NUM_STREAMS-1:0]             head_desc;
  logic        [NUM_STREAMS-1:0][ OCC_W-1:0] occupancy;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      alloc_stream[port] = 1'(port);
      wr_last[port]      = i_wr_word[port] == 3'(WORDS_PER_FRAME - 1);
    end
  end

  btn_lbuf #(
      .Z(Z),
      .NUM_PORTS(NUM_PORTS),
      .SLOTS(SLOTS)
  ) u_lbuf (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_slot(alloc_slot),
      .i_alloc_take(i_alloc_take),
      .i_alloc_stream(alloc_stream),
      .i_rsv(i_rsv),
      .i_slot_wait(i_slot_wait),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_slot(i_wr_slot),
      .i_wr_word(i_wr_word),
      .i_wr_data('0),
      .i_wr_last(wr_last),
      .i_wr_desc(i_wr_desc),
      .o_head_valid(head_valid),
      .o_head_slot(head_slot),
      .o_head_desc(head_desc),
      .i_head_pop(i_head_pop),
      .i_rd_en(i_rd_en),
      .i_rd_slot(i_rd_slot),
      .i_rd_pair(i_rd_pair),
      .o_rd_data(),
      .i_free(i_free),
      .i_free_slot(i_free_slot),
      .o_occupancy(occupancy),
      .o_occupancy_peak()
  );

  // RECORD OF EVERY SLOT
  logic        [  NUM_PORTS-1:0]            granted;
  logic        [      SLOTS-1:0]            slot_free;
  logic        [      SLOTS-1:0]            slot_taken;
  logic        [      SLOTS-1:0]            slot_queued;
  logic        [      SLOTS-1:0]            slot_popped;
  logic        [      SLOTS-1:0]            slot_owner;
  logic        [      SLOTS-1:0][SEQ_W-1:0] slot_seq;
  logic        [      SLOTS-1:0][      2:0] slot_next_word;
  frame_desc_t [      SLOTS-1:0]            slot_desc;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] take_seq;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] done_seq;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] pop_seq;
  logic        [NUM_STREAMS-1:0][OCC_W-1:0] held;
  logic        [NUM_STREAMS-1:0][OCC_W-1:0] held_taken;
  logic        [NUM_STREAMS-1:0][OCC_W-1:0] held_queued;
  logic        [  NUM_PORTS-1:0]            offer_free;
  logic        [  NUM_PORTS-1:0]            write_oldest;
  logic        [NUM_STREAMS-1:0]            waiting;
  logic        [NUM_STREAMS-1:0]            head_oldest;
  logic                                     free_popped;

  assign granted = i_wr_valid & wr_ready;

  btn_lbuf_record #(
      .NUM_PORTS(NUM_PORTS),
      .SLOTS(SLOTS),
      .SEQ_W(SEQ_W)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_take(i_alloc_take),
      .i_alloc_slot(alloc_slot),
      .i_alloc_stream(alloc_stream),
      .i_wr_granted(granted),
      .i_wr_slot(i_wr_slot),
      .i_wr_word(i_wr_word),
      .i_wr_last(wr_last),
      .i_wr_desc(i_wr_desc),
      .i_head_pop(i_head_pop),
      .i_head_slot(head_slot),
      .i_head_desc(head_desc),
      .i_free(i_free),
      .i_free_slot(i_free_slot),
      .o_free(slot_free),
      .o_taken(slot_taken),
      .o_queued(slot_queued),
      .o_popped(slot_popped),
      .o_owner(slot_owner),
      .o_seq(slot_seq),
      .o_next_word(slot_next_word),
      .o_desc(slot_desc),
      .o_take_seq(take_seq),
      .o_done_seq(done_seq),
      .o_pop_seq(pop_seq),
      .o_held(held),
      .o_held_taken(held_taken),
      .o_held_queued(held_queued),
      .o_offer_free(offer_free),
      .o_write_oldest(write_oldest),
      .o_waiting(waiting),
      .o_head_oldest(head_oldest),
      .o_free_popped(free_popped)
  );

  // INGRESS RULES
  // A port takes only the slot offered to it and writes the five words of
  // its frames in take order, so a write goes to the oldest frame of the port
  // that is not complete. btn_ing_formal proves these rules of btn_ing.
  always_comb begin
    if (i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_alloc_take[port]) begin
          assume (alloc_valid[port]);
        end
        if (i_wr_valid[port]) begin
          assume (write_oldest[port]);
          assume (32'(i_wr_word[port]) < WORDS_PER_FRAME);
          assume (i_wr_desc[port].stream == 1'(port));
        end
      end
    end
  end

  // DISPATCHER RULES
  // The dispatcher pops only a valid head and frees a popped slot once, in a
  // later cycle. Load reads are free, because no property covers the data.
  always_comb begin
    if (i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (i_head_pop[s]) begin
          assume (head_valid[s]);
        end
      end
      if (i_free) begin
        assume (free_popped);
      end
    end
  end

  // FIFO CONTENTS
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] queued;
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] open;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      queued[s] = done_seq[s] - pop_seq[s];
      open[s]   = take_seq[s] - done_seq[s];
    end
  end

  // The pointers wrap by overflow, so SLOTS must be a power of two here.
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_fifo
    localparam int PTR_W = $clog2(SLOTS);

    logic [PTR_W-1:0] read_ptr;
    logic [PTR_W-1:0] write_ptr;
    logic [OCC_W-1:0] count;
    logic [SLOTS-1:0][SLOT_W-1:0] entry_slot;
    frame_desc_t [SLOTS-1:0] entry_desc;

    assign read_ptr  = u_lbuf.g_arrival[stream].u_fifo.read_ptr_r;
    assign write_ptr = u_lbuf.g_arrival[stream].u_fifo.write_ptr_r;
    assign count     = u_lbuf.g_arrival[stream].u_fifo.count_r;

    for (genvar k = 0; k < SLOTS; k++) begin : g_entry
      logic [SLOT_W+DESC_W-1:0] entry;

      assign entry = u_lbuf.g_arrival[stream].u_fifo.entry_r[read_ptr+PTR_W'(k)];
      assign entry_slot[k] = entry[SLOT_W+DESC_W-1-:SLOT_W];
      assign entry_desc[k] = entry[DESC_W-1:0];
    end

    always_comb begin
      if (i_rst_n) begin
        assert (32'(queued[stream]) == 32'(count));
        assert (write_ptr == read_ptr + PTR_W'(count));
        for (int k = 0; k < SLOTS; k++) begin
          if (k < 32'(count)) begin
            assert (slot_queued[entry_slot[k]]);
            assert (slot_owner[entry_slot[k]] == 1'(stream));
            assert (slot_seq[entry_slot[k]] == pop_seq[stream] + SEQ_W'(k));
            assert (entry_desc[k] == slot_desc[entry_slot[k]]);
          end
        end
      end
    end
  end

  // WRITE WAITS
  logic [NUM_PORTS-1:0] waited_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waited_r <= '0;
    end else begin
      waited_r <= i_wr_valid & ~wr_ready;
    end
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
      // a write that waits is granted in the next cycle
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (waited_r[port]) begin
          assert (wr_ready[port]);
        end
      end

      // a slot is offered only while no frame owns it, and never to both ports
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (alloc_valid[port]) begin
          assert (offer_free[port]);
        end
      end
      if (NUM_PORTS == 2) begin
        if (&alloc_valid) begin
          assert (alloc_slot[0] != alloc_slot[NUM_PORTS-1]);
        end
      end

      // heads in take order per stream, each complete frame exactly once
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (head_valid[s] == waiting[s]);
        if (head_valid[s]) begin
          assert (head_oldest[s]);
        end
      end

      // occupancy equals the slots each stream owns
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (occupancy[s] == held[s]);
      end

      // helper invariants of the slot record
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (u_lbuf.free_r[slot] == slot_free[slot]);
        if (!slot_free[slot]) begin
          assert (u_lbuf.slot_stream_r[slot] == slot_owner[slot]);
          assert ((NUM_PORTS == 2) || (slot_owner[slot] == 1'b0));
        end
        if (slot_taken[slot]) begin
          assert (SEQ_W'(slot_seq[slot] - done_seq[slot_owner[slot]]) < open[slot_owner[slot]]);
          assert (32'(slot_next_word[slot]) < WORDS_PER_FRAME);
          if (slot_seq[slot] != done_seq[slot_owner[slot]]) begin
            assert (slot_next_word[slot] == '0);
          end
        end
        if (slot_queued[slot]) begin
          assert (SEQ_W'(slot_seq[slot] - pop_seq[slot_owner[slot]]) < queued[slot_owner[slot]]);
        end
        for (int other = 0; other < SLOTS; other++) begin
          if ((other != slot) && !slot_free[slot] && !slot_free[other]
              && !slot_popped[slot] && !slot_popped[other]
              && (slot_owner[slot] == slot_owner[other])) begin
            assert (slot_seq[slot] != slot_seq[other]);
          end
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (32'(open[s]) == 32'(held_taken[s]));
        assert (32'(queued[s]) == 32'(held_queued[s]));
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (i_head_pop[0] && (pop_seq[0] == SEQ_W'(2)));
      cover (i_head_pop[NUM_STREAMS-1] && (NUM_PORTS == 2));
      cover (held[0] + held[1] == OCC_W'(SLOTS));
      cover (i_alloc_take[0] && (take_seq[0] == SEQ_W'(SLOTS)));
      cover (waited_r[NUM_PORTS-1] && (NUM_PORTS == 2));
    end
  end
`endif

endmodule
