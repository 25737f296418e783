// Frame LLR buffer: slot allocation, two word-parity banks and per-stream arrival FIFOs.
module btn_lbuf
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int NUM_PORTS = 1,
    parameter int SLOTS = 16,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int OCC_W = $clog2(SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // SLOT ALLOCATION PER INGRESS PORT
    output logic [NUM_PORTS-1:0]             o_alloc_valid,
    output logic [NUM_PORTS-1:0][SLOT_W-1:0] o_alloc_slot,
    input  logic [NUM_PORTS-1:0]             i_alloc_take,
    input  logic [NUM_PORTS-1:0]             i_alloc_stream,

    // SLOT RESERVES
    input logic [NUM_STREAMS-1:0][OCC_W-1:0] i_rsv,
    input logic [NUM_STREAMS-1:0]            i_slot_wait,

    // WORD WRITE PER INGRESS PORT
    input  logic        [NUM_PORTS-1:0]                            i_wr_valid,
    output logic        [NUM_PORTS-1:0]                            o_wr_ready,
    input  logic        [NUM_PORTS-1:0][               SLOT_W-1:0] i_wr_slot,
    input  logic        [NUM_PORTS-1:0][                      2:0] i_wr_word,
    input  logic        [NUM_PORTS-1:0][COLS_PER_WORD*Z*LLR_W-1:0] i_wr_data,
    input  logic        [NUM_PORTS-1:0]                            i_wr_last,
    input  frame_desc_t [NUM_PORTS-1:0]                            i_wr_desc,

    // ARRIVAL FIFO HEADS
    output logic        [NUM_STREAMS-1:0]             o_head_valid,
    output logic        [NUM_STREAMS-1:0][SLOT_W-1:0] o_head_slot,
    output frame_desc_t [NUM_STREAMS-1:0]             o_head_desc,
    input  logic        [NUM_STREAMS-1:0]             i_head_pop,

    // LOAD READ: words 2 x pair and 2 x pair + 1, two cycles after the request
    input  logic                             i_rd_en,
    input  logic [               SLOT_W-1:0] i_rd_slot,
    input  logic [                      1:0] i_rd_pair,
    output logic [COLS_PER_BEAT*Z*LLR_W-1:0] o_rd_data,
    input  logic                             i_free,
    input  logic [               SLOT_W-1:0] i_free_slot,

    // OCCUPANCY
    output logic [NUM_STREAMS-1:0][OCC_W-1:0] o_occupancy,
    output logic [      OCC_W-1:0]            o_occupancy_peak
);

  localparam int WORD_W = COLS_PER_WORD * Z * LLR_W;
  localparam int EVEN_WORDS = 3;  // words 0, 2 and 4 of a frame
  localparam int ODD_WORDS = 2;  // words 1 and 3
  localparam int EVEN_DEPTH = SLOTS * EVEN_WORDS;
  localparam int ODD_DEPTH = SLOTS * ODD_WORDS;
  localparam int EVEN_ADDR_W = $clog2(EVEN_DEPTH);
  localparam int ODD_ADDR_W = $clog2(ODD_DEPTH);
  localparam int ENTRY_W_FIFO = SLOT_W + $bits(frame_desc_t);

  // FREE SLOTS
  logic [ SLOTS-1:0] free_r;
  logic [ SLOTS-1:0] slot_stream_r;
  logic [SLOT_W-1:0] lowest_free;
  logic              any_free;
  logic              single_turn_r;  // port offered a lone free slot in RX2

  always_comb begin
    lowest_free = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (free_r[slot]) begin
        lowest_free = SLOT_W'(slot);
      end
    end
  end

  assign any_free = |free_r;

  // Ports 0 and 1 get the lowest and highest free slot. A lone free slot is
  // offered to one port at a time, alternating every cycle, so the two ports
  // never take the same slot.
  logic [NUM_PORTS-1:0] allow_r;

  if (NUM_PORTS == 1) begin : g_one_port
    assign o_alloc_valid[0] = any_free && allow_r[0];
    assign o_alloc_slot[0]  = lowest_free;
  end else begin : g_two_ports
    logic [SLOT_W-1:0] highest_free;
    logic              several_free;

    always_comb begin
      highest_free = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (free_r[slot]) begin
          highest_free = SLOT_W'(slot);
        end
      end
    end

    assign several_free     = lowest_free != highest_free;
    assign o_alloc_valid[0] = (several_free || (any_free && !single_turn_r)) && allow_r[0];
    assign o_alloc_valid[1] = (several_free || (any_free && single_turn_r)) && allow_r[1];
    assign o_alloc_slot[0]  = lowest_free;
    assign o_alloc_slot[1]  = highest_free;
  end

  logic [SLOTS-1:0] taken;
  logic [SLOTS-1:0] released;

  always_comb begin
    taken    = '0;
    released = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_alloc_take[port]) begin
        taken[o_alloc_slot[port]] = 1'b1;
      end
    end
    if (i_free) begin
      released[i_free_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r        <= '1;
      single_turn_r <= 1'b0;
    end else begin
      free_r        <= (free_r & ~taken) | released;
      single_turn_r <= !single_turn_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_alloc_take[port]) begin
        slot_stream_r[o_alloc_slot[port]] <= i_alloc_stream[port];
      end
    end
  end

  // OCCUPANCY
  logic [NUM_STREAMS-1:0][OCC_W-1:0] occupancy_r;
  logic [NUM_STREAMS-1:0][OCC_W-1:0] occupancy_nxt;
  logic [OCC_W-1:0] total_nxt;
  logic [OCC_W-1:0] peak_r;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      occupancy_nxt[stream] = occupancy_r[stream];
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_alloc_take[port] && (i_alloc_stream[port] == 1'(stream))) begin
          occupancy_nxt[stream] = occupancy_nxt[stream] + 1'b1;
        end
      end
      if (i_free && (slot_stream_r[i_free_slot] == 1'(stream))) begin
        occupancy_nxt[stream] = occupancy_nxt[stream] - 1'b1;
      end
    end
    total_nxt = occupancy_nxt[0] + occupancy_nxt[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
      peak_r      <= '0;
    end else begin
      occupancy_r <= occupancy_nxt;
      if (total_nxt > peak_r) begin
        peak_r <= total_nxt;
      end
    end
  end

  assign o_occupancy = occupancy_r;

  // RESERVES
  // A port may take a slot while the free slots exceed the other stream's
  // unmet reserve. The test uses the occupancy after this cycle's takes and
  // releases, so the registered result is exact for the next cycle.
  logic [NUM_STREAMS-1:0][OCC_W-1:0] unmet_nxt;
  logic [      OCC_W-1:0]            free_nxt;

  always_comb begin
    free_nxt = OCC_W'(SLOTS) - total_nxt;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      unmet_nxt[stream] = '0;
      if (i_slot_wait[stream] && (i_rsv[stream] > occupancy_nxt[stream])) begin
        unmet_nxt[stream] = i_rsv[stream] - occupancy_nxt[stream];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allow_r <= '1;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        allow_r[port] <= (NUM_PORTS == 1) || (free_nxt > unmet_nxt[1-port]);
      end
    end
  end
  assign o_occupancy_peak = peak_r;

  // WRITE ARBITER
  logic [NUM_PORTS-1:0] grant;
  logic                 wr_en;
  logic                 wr_port;

  if (NUM_PORTS == 1) begin : g_one_writer
    assign o_wr_ready[0] = 1'b1;
    assign wr_port = 1'b0;
  end else begin : g_two_writers
    // Round robin: the port granted last yields to the other when both wait.
    logic priority_r;

    assign o_wr_ready[0] = !(i_wr_valid[1] && priority_r);
    assign o_wr_ready[1] = !(i_wr_valid[0] && !priority_r);
    assign wr_port = grant[1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        priority_r <= 1'b0;
      end else if (wr_en) begin
        priority_r <= !wr_port;
      end
    end
  end

  assign grant = i_wr_valid & o_wr_ready;
  assign wr_en = |grant;

  logic        [SLOT_W-1:0] wr_slot;
  logic        [       2:0] wr_word;
  logic        [WORD_W-1:0] wr_data;
  logic                     wr_last;
  frame_desc_t              wr_desc;

  assign wr_slot = i_wr_slot[wr_port];
  assign wr_word = i_wr_word[wr_port];
  assign wr_data = i_wr_data[wr_port];
  assign wr_last = i_wr_last[wr_port];
  assign wr_desc = i_wr_desc[wr_port];

  // WORD BANKS
  // Even words sit at slot * 3 + word / 2 and odd words at slot * 2 + word / 2.
  // Each port's addresses are formed ahead of the grant, so the grant only
  // selects one of them on its way to the RAM tiles.
  logic [  NUM_PORTS-1:0][EVEN_ADDR_W-1:0] port_even_addr;
  logic [  NUM_PORTS-1:0][ ODD_ADDR_W-1:0] port_odd_addr;
  logic [EVEN_ADDR_W-1:0]                  even_wr_addr;
  logic [ ODD_ADDR_W-1:0]                  odd_wr_addr;
  logic                                    even_rd_en_r;
  logic                                    odd_rd_en_r;
  logic [EVEN_ADDR_W-1:0]                  even_rd_addr_r;
  logic [ ODD_ADDR_W-1:0]                  odd_rd_addr_r;
  logic [     WORD_W-1:0]                  even_rd_data;
  logic [     WORD_W-1:0]                  odd_rd_data;

  function automatic logic [EVEN_ADDR_W-1:0] even_addr(input logic [SLOT_W-1:0] slot,
                                                       input logic [1:0] pair);
    return EVEN_ADDR_W'(slot) * EVEN_ADDR_W'(EVEN_WORDS) + EVEN_ADDR_W'(pair);
  endfunction

  function automatic logic [ODD_ADDR_W-1:0] odd_addr(input logic [SLOT_W-1:0] slot,
                                                     input logic pair);
    return ODD_ADDR_W'(slot) * ODD_ADDR_W'(ODD_WORDS) + ODD_ADDR_W'(pair);
  endfunction

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_addr
    assign port_even_addr[port] = even_addr(i_wr_slot[port], i_wr_word[port][2:1]);
    assign port_odd_addr[port]  = odd_addr(i_wr_slot[port], i_wr_word[port][1]);
  end

  assign even_wr_addr = port_even_addr[wr_port];
  assign odd_wr_addr  = port_odd_addr[wr_port];

  // READ REQUEST
  // Each read address bit drives every tile of its bank, so it comes straight
  // from a register and the address arithmetic sits a cycle ahead of it. Pair
  // 2 has no odd word, so the odd bank is not read for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      even_rd_en_r <= 1'b0;
      odd_rd_en_r  <= 1'b0;
    end else begin
      even_rd_en_r <= i_rd_en;
      odd_rd_en_r  <= i_rd_en && !i_rd_pair[1];
    end
  end

  always_ff @(posedge i_clk) begin
    even_rd_addr_r <= even_addr(i_rd_slot, i_rd_pair);
    odd_rd_addr_r  <= odd_addr(i_rd_slot, i_rd_pair[0]);
  end

  btn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(EVEN_DEPTH)
  ) u_even_bank (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (wr_en && !wr_word[0]),
      .i_wr_addr(even_wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (even_rd_en_r),
      .i_rd_addr(even_rd_addr_r),
      .o_rd_data(even_rd_data)
  );

  btn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(ODD_DEPTH)
  ) u_odd_bank (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (wr_en && wr_word[0]),
      .i_wr_addr(odd_wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (odd_rd_en_r),
      .i_rd_addr(odd_rd_addr_r),
      .o_rd_data(odd_rd_data)
  );

  assign o_rd_data = {odd_rd_data, even_rd_data};

  // ARRIVAL FIFOS
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_arrival
    logic [ENTRY_W_FIFO-1:0] head;

    btn_lbuf_fifo #(
        .WIDTH(ENTRY_W_FIFO),
        .DEPTH(SLOTS)
    ) u_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (wr_en && wr_last && (wr_desc.stream == 1'(stream))),
        .i_push_data ({wr_slot, wr_desc}),
        .o_head_valid(o_head_valid[stream]),
        .o_head_data (head),
        .i_pop       (i_head_pop[stream])
    );

    assign o_head_slot[stream] = head[ENTRY_W_FIFO-1-:SLOT_W];
    assign o_head_desc[stream] = head[$bits(frame_desc_t)-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Slot life: free, taken by a port, queued after word 4, popped, freed.
  localparam logic [1:0] LIFE_FREE = 2'd0;
  localparam logic [1:0] LIFE_TAKEN = 2'd1;
  localparam logic [1:0] LIFE_QUEUED = 2'd2;
  localparam logic [1:0] LIFE_POPPED = 2'd3;

  logic [SLOTS-1:0][1:0] life_r;
  logic [SLOTS-1:0][2:0] next_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      life_r      <= '0;
      next_word_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_alloc_take[port]) begin
          life_r[o_alloc_slot[port]]      <= LIFE_TAKEN;
          next_word_r[o_alloc_slot[port]] <= '0;
        end
      end
      if (wr_en) begin
        next_word_r[wr_slot] <= wr_word + 1'b1;
        if (wr_last) begin
          life_r[wr_slot] <= LIFE_QUEUED;
        end
      end
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (i_head_pop[stream]) begin
          life_r[o_head_slot[stream]] <= LIFE_POPPED;
        end
      end
      if (i_free) begin
        life_r[i_free_slot] <= LIFE_FREE;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_take[port] |-> o_alloc_valid[port]);
    a_offer_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_alloc_valid[port] |-> free_r[o_alloc_slot[port]] && life_r[o_alloc_slot[port]] == LIFE_FREE);
    a_wr_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] && !o_wr_ready[port] |=> i_wr_valid[port]);
    a_wr_hold_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] && !o_wr_ready[port] |=> $stable(
        i_wr_slot[port]
    ));
    a_wr_hold_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] && !o_wr_ready[port] |=> $stable(
        i_wr_word[port]
    ));
    a_wr_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] && !o_wr_ready[port] |=> o_wr_ready[port]);
  end

  if (NUM_PORTS == 2) begin : g_pair_checks
    a_distinct_takes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        &i_alloc_take |-> o_alloc_slot[0] != o_alloc_slot[1]);
    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&grant));
  end

  a_write_taken_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> life_r[wr_slot] == LIFE_TAKEN);
  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> wr_word == next_word_r[wr_slot]);
  a_five_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_en |-> wr_last == (wr_word == 3'(WORDS_PER_FRAME - 1)));
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream_checks
    a_pop_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_head_pop[stream] |-> life_r[o_head_slot[stream]] == LIFE_QUEUED);
    a_queue_stream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_head_valid[stream] |-> o_head_desc[stream].stream == 1'(stream));
  end

  logic read_at_pop;

  always_comb begin
    read_at_pop = 1'b0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (i_head_pop[stream] && (o_head_slot[stream] == i_rd_slot)) begin
        read_at_pop = 1'b1;
      end
    end
  end

  a_read_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> life_r[i_rd_slot] == LIFE_POPPED || read_at_pop);
  a_read_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> i_rd_pair <= 2'd2);
  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> life_r[i_free_slot] == LIFE_POPPED && !free_r[i_free_slot]);
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(total_nxt) <= SLOTS);
  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(occupancy_r[0]) + 32'(occupancy_r[1]) + 32'($countones(
      free_r
  )) == SLOTS);
`endif

endmodule
