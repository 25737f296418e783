// Slot turnover: stop order, result-stage moves, frame entry and next stop.
module btn_core_turn
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter  int SLOTS  = 4,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // SLOTS
    input slot_state_e [ SLOTS-1:0] i_state,
    input logic                     i_stop,      // first cycle of a slot in DONE
    input logic        [SLOT_W-1:0] i_stop_slot,

    // STAGES
    input logic              i_stage_full,
    input logic [STOP_W-1:0] i_stage_budget,
    input logic              i_result_free,

    // DECISIONS
    output logic              o_enter,
    output logic [SLOT_W-1:0] o_enter_slot,
    output logic              o_move,
    output logic [SLOT_W-1:0] o_move_slot,
    output logic [STOP_W-1:0] o_next_stop
);

  localparam int COUNT_W = $clog2(SLOTS + 1);

  // STOP ORDER
  // Done slots queue for the result stage in the order they stopped. The slot
  // that stops in this cycle's decision goes straight through when the queue
  // is empty.
  logic [  SLOTS-1:0][SLOT_W-1:0] queue_r;
  logic [  SLOTS-1:0][SLOT_W-1:0] queue_nxt;
  logic [COUNT_W-1:0]             count_r;
  logic                           queued;
  logic                           pop;
  logic                           push;

  assign queued      = count_r != '0;
  assign o_move      = i_result_free && (queued || i_stop);
  assign o_move_slot = queued ? queue_r[0] : i_stop_slot;
  assign pop         = o_move && queued;
  assign push        = i_stop && !(o_move && !queued);

  always_comb begin
    queue_nxt = queue_r;
    if (pop) begin
      for (int entry = 0; entry < SLOTS - 1; entry++) begin
        queue_nxt[entry] = queue_r[entry+1];
      end
    end
    if (push) begin
      queue_nxt[SLOT_W'(count_r-COUNT_W'(pop))] = i_stop_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // ENTRY
  // A staged frame takes a free slot at once, otherwise the slot that moves
  // its result out in this cycle.
  logic              any_free;
  logic [SLOT_W-1:0] free_slot;

  always_comb begin
    any_free  = 1'b0;
    free_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (i_state[slot] == SLOT_FREE) begin
        any_free  = 1'b1;
        free_slot = SLOT_W'(slot);
      end
    end
  end

  assign o_enter      = i_stage_full && (any_free || o_move);
  assign o_enter_slot = any_free ? free_slot : o_move_slot;

  // NEXT STOP
  // Cycles left to the bound 4 x M x max_iter, counted from the slot's entry.
  logic [ SLOTS-1:0][STOP_W-1:0] left_r;
  logic [STOP_W-1:0]             nearest;
  logic [STOP_W-1:0]             next_stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (o_enter && o_enter_slot == SLOT_W'(slot)) begin
          left_r[slot] <= i_stage_budget;
        end else if (i_state[slot] == SLOT_RUN && left_r[slot] != '0) begin
          left_r[slot] <= left_r[slot] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    nearest = '1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_state[slot] != SLOT_RUN) begin
        nearest = '0;
      end else if (left_r[slot] < nearest) begin
        nearest = left_r[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_stop_r <= '0;
    end else begin
      next_stop_r <= nearest;
    end
  end

  assign o_next_stop = next_stop_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_queue_bound :
  assert property (count_r <= COUNT_W'(SLOTS));

  a_stop_done :
  assert property (i_stop |-> i_state[i_stop_slot] == SLOT_DONE);

  a_move_done :
  assert property (o_move |-> i_state[o_move_slot] == SLOT_DONE);

  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_entry_assert
    a_queued_done :
    assert property (COUNT_W'(entry) < count_r |-> i_state[queue_r[entry]] == SLOT_DONE);
  end

  a_enter_vacant :
  assert property (o_enter |-> i_state[o_enter_slot] == SLOT_FREE
                   || (o_move && o_move_slot == o_enter_slot));

  // every done slot is queued or stopping now, exactly once
  int done_count;

  always_comb begin
    done_count = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      done_count += (i_state[slot] == SLOT_DONE) ? 1 : 0;
    end
  end

  a_done_queued :
  assert property (done_count == int'(count_r) + (i_stop ? 1 : 0));
`endif

endmodule
