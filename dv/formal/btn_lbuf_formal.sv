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
    input logic        [NUM_STREAMS-1:0]             i_first_wait,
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

  localparam logic [1:0] LIFE_FREE = 2'd0;
  localparam logic [1:0] LIFE_TAKEN = 2'd1;
  localparam logic [1:0] LIFE_QUEUED = 2'd2;
  localparam logic [1:0] LIFE_POPPED = 2'd3;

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
      .i_first_wait(i_first_wait),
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
  // Each port numbers the frames of its stream at the slot take.
  logic        [      SLOTS-1:0][      1:0] life_r;
  logic        [      SLOTS-1:0]            owner_r;
  logic        [      SLOTS-1:0][SEQ_W-1:0] seq_r;
  logic        [      SLOTS-1:0][      2:0] next_word_r;
  frame_desc_t [      SLOTS-1:0]            desc_r;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] take_seq_r;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] done_seq_r;
  logic        [NUM_STREAMS-1:0][SEQ_W-1:0] pop_seq_r;
  logic        [  NUM_PORTS-1:0]            granted;

  assign granted = i_wr_valid & wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      life_r     <= '0;
      take_seq_r <= '0;
      done_seq_r <= '0;
      pop_seq_r  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_alloc_take[port]) begin
          life_r[alloc_slot[port]]      <= LIFE_TAKEN;
          owner_r[alloc_slot[port]]     <= 1'(port);
          seq_r[alloc_slot[port]]       <= take_seq_r[port];
          next_word_r[alloc_slot[port]] <= '0;
          take_seq_r[port]              <= take_seq_r[port] + 1'b1;
        end
        if (granted[port]) begin
          next_word_r[i_wr_slot[port]] <= i_wr_word[port] + 1'b1;
          if (wr_last[port]) begin
            life_r[i_wr_slot[port]] <= LIFE_QUEUED;
            desc_r[i_wr_slot[port]] <= i_wr_desc[port];
            done_seq_r[port]        <= done_seq_r[port] + 1'b1;
          end
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (i_head_pop[s]) begin
          life_r[head_slot[s]] <= LIFE_POPPED;
          pop_seq_r[s]         <= pop_seq_r[s] + 1'b1;
        end
      end
      if (i_free) begin
        life_r[i_free_slot] <= LIFE_FREE;
      end
    end
  end

  // INGRESS RULES
  // A port takes only the slot offered to it and writes the five words of
  // its frames in take order, so a write goes to the oldest frame of the port
  // that is not complete.
  always_comb begin
    if (i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_alloc_take[port]) begin
          assume (alloc_valid[port]);
        end
        if (i_wr_valid[port]) begin
          assume (life_r[i_wr_slot[port]] == LIFE_TAKEN);
          assume (owner_r[i_wr_slot[port]] == 1'(port));
          assume (seq_r[i_wr_slot[port]] == done_seq_r[port]);
          assume (i_wr_word[port] == next_word_r[i_wr_slot[port]]);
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
        assume (life_r[i_free_slot] == LIFE_POPPED);
      end
    end
  end

  // FIFO CONTENTS
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] queued;
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] open;
  logic [NUM_STREAMS-1:0][OCC_W-1:0] held;
  logic [NUM_STREAMS-1:0][OCC_W-1:0] held_taken;
  logic [NUM_STREAMS-1:0][OCC_W-1:0] held_queued;

  always_comb begin
    held        = '0;
    held_taken  = '0;
    held_queued = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      queued[s] = done_seq_r[s] - pop_seq_r[s];
      open[s]   = take_seq_r[s] - done_seq_r[s];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (life_r[slot] != LIFE_FREE) begin
        held[owner_r[slot]] = held[owner_r[slot]] + 1'b1;
      end
      if (life_r[slot] == LIFE_TAKEN) begin
        held_taken[owner_r[slot]] = held_taken[owner_r[slot]] + 1'b1;
      end
      if (life_r[slot] == LIFE_QUEUED) begin
        held_queued[owner_r[slot]] = held_queued[owner_r[slot]] + 1'b1;
      end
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
            assert (life_r[entry_slot[k]] == LIFE_QUEUED);
            assert (owner_r[entry_slot[k]] == 1'(stream));
            assert (seq_r[entry_slot[k]] == pop_seq_r[stream] + SEQ_W'(k));
            assert (entry_desc[k] == desc_r[entry_slot[k]]);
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
          assert (life_r[alloc_slot[port]] == LIFE_FREE);
        end
      end
      if (NUM_PORTS == 2) begin
        if (&alloc_valid) begin
          assert (alloc_slot[0] != alloc_slot[NUM_PORTS-1]);
        end
      end

      // heads in take order per stream, each complete frame exactly once
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (head_valid[s] == (queued[s] != '0));
        if (head_valid[s]) begin
          assert (life_r[head_slot[s]] == LIFE_QUEUED);
          assert (owner_r[head_slot[s]] == 1'(s));
          assert (seq_r[head_slot[s]] == pop_seq_r[s]);
          assert (head_desc[s] == desc_r[head_slot[s]]);
        end
      end

      // occupancy equals the slots each stream owns
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (occupancy[s] == held[s]);
      end

      // helper invariants of the slot record
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (u_lbuf.free_r[slot] == (life_r[slot] == LIFE_FREE));
        if (life_r[slot] != LIFE_FREE) begin
          assert (u_lbuf.slot_stream_r[slot] == owner_r[slot]);
          assert ((NUM_PORTS == 2) || (owner_r[slot] == 1'b0));
        end
        if (life_r[slot] == LIFE_TAKEN) begin
          assert (SEQ_W'(seq_r[slot] - done_seq_r[owner_r[slot]]) < open[owner_r[slot]]);
          assert (32'(next_word_r[slot]) < WORDS_PER_FRAME);
          if (seq_r[slot] != done_seq_r[owner_r[slot]]) begin
            assert (next_word_r[slot] == '0);
          end
        end
        if (life_r[slot] == LIFE_QUEUED) begin
          assert (SEQ_W'(seq_r[slot] - pop_seq_r[owner_r[slot]]) < queued[owner_r[slot]]);
        end
        for (int other = 0; other < SLOTS; other++) begin
          if ((other != slot) && (life_r[slot] != LIFE_FREE) && (life_r[other] != LIFE_FREE)
              && (life_r[slot] != LIFE_POPPED) && (life_r[other] != LIFE_POPPED)
              && (owner_r[slot] == owner_r[other])) begin
            assert (seq_r[slot] != seq_r[other]);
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
      cover (i_head_pop[0] && (pop_seq_r[0] == SEQ_W'(2)));
      cover (i_head_pop[NUM_STREAMS-1] && (NUM_PORTS == 2));
      cover (held[0] + held[1] == OCC_W'(SLOTS));
      cover (i_alloc_take[0] && (take_seq_r[0] == SEQ_W'(SLOTS)));
      cover (waited_r[NUM_PORTS-1] && (NUM_PORTS == 2));
    end
  end
`endif

endmodule
