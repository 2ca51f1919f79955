// Random draws of a unit testbench, included inside its top module
// Draws go through functions that Verilator keeps out of line, so the plain
// and the coverage build draw the same sequence from one seed. Inline
// $urandom calls in neighbouring statements are merged or repeated
// differently in the two. The count and checksum printed at the end let
// the two builds be compared.
int unsigned stimulus_draws = 0;
int unsigned stimulus_checksum = 0;

function automatic int unsigned draw_word();
  /*verilator no_inline_task*/
  return $urandom;
endfunction

function automatic int unsigned draw_range(int unsigned high, int unsigned low);
  /*verilator no_inline_task*/
  return $urandom_range(high, low);
endfunction

function automatic int unsigned count_draw(int unsigned value);
  stimulus_draws++;
  stimulus_checksum = {stimulus_checksum[26:0], stimulus_checksum[31:27]} ^ value;
  return value;
endfunction

function automatic int unsigned random_word();
  return count_draw(draw_word());
endfunction

function automatic int unsigned random_range(int unsigned high, int unsigned low = 0);
  return count_draw(draw_range(high, low));
endfunction

final $display("%m: %0d random draws, checksum %08h", stimulus_draws, stimulus_checksum);
