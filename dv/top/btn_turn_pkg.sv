// Slot turnover figures summed over every core of the design.
package btn_turn_pkg;

  longint held_sum;
  longint stage_sum;
  longint result_sum;
  int held_max;
  int stage_max;
  int result_max;
  int frames;
  int stages;
  bit printed;

  function automatic void add_frame(int held, int result_wait);
    frames++;
    held_sum += held;
    result_sum += result_wait;
    if (held > held_max) held_max = held;
    if (result_wait > result_max) result_max = result_wait;
  endfunction

  function automatic void add_stage(int stage_wait);
    stages++;
    stage_sum += stage_wait;
    if (stage_wait > stage_max) stage_max = stage_wait;
  endfunction

  function automatic real mean(longint sum, int count);
    return (count == 0) ? 0.0 : real'(sum) / real'(count);
  endfunction

  // The first core to finish prints for all of them.
  function automatic void report();
    if (printed) return;
    printed = 1'b1;
    $display("turnover: slot held beyond 4 x M x iterations, mean %.2f, max %0d cycles, %0d frames",
             mean(held_sum, frames), held_max, frames);
    $display("turnover: stage wait, mean %.2f, max %0d cycles, %0d frames", mean(stage_sum, stages
             ), stage_max, stages);
    $display("turnover: result-stage wait, mean %.2f, max %0d cycles, %0d frames", mean(
             result_sum, frames), result_max, frames);
  endfunction

endpackage
