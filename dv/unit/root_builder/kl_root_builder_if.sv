interface kl_root_builder_if (
    input logic clk
);
  import kl_pkg::*;

  localparam int unsigned RUN_COUNT_W = 10;
  localparam int unsigned RUN_LINE_COUNT_W = 6;
  localparam int unsigned QUARTERS = 4;

  logic rst_n;

  // list load
  logic load_valid;
  logic load_ready;
  root_entry_t load_entry;
  logic load_last;

  // edit
  logic edit_valid;
  logic edit_ready;
  logic [ROOT_BITS-1:0] edit_prefix;
  logic [ROOT_LENGTH_W-1:0] edit_length;
  logic [ROOT_LENGTH_W-1:0] edit_scope;
  logic edit_leaf_valid;
  result_t edit_leaf_result;
  logic [ROOT_LENGTH_W-1:0] edit_leaf_length;
  child_mode_e edit_child_mode;
  node_ptr_t edit_child;
  logic edit_done;
  logic edit_capacity;
  logic edit_error;
  logic [RUN_COUNT_W-1:0] edit_runs;

  // current list
  logic [RUN_COUNT_W-1:0] runs;
  node_format_e format;
  logic [RUN_LINE_COUNT_W-1:0] run_lines;

  // emission
  logic emit_valid;
  logic emit_ready;
  logic [1:0] emit_quarter;
  logic [ROOT_LINE_W-1:0] emit_fence_line;
  logic [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] emit_run_line;

  // node lines
  logic line_valid;
  logic line_ready;
  logic line_fence;
  logic [ROOT_LINE_W-1:0] line_number;
  logic [ROOT_RUN_LINE_W-1:0] line_data;
  logic [QUARTERS-1:0] line_wmask;
  logic [QUARTERS-1:0] line_poison;
  logic line_last;

  logic ecc_corrected;
  logic ecc_uncorrectable;

  // bit flips in one list line of both banks, applied by the top at the next rising edge
  logic inject_valid;
  int unsigned inject_line;
  int unsigned inject_flips;
  int unsigned inject_bit[2];
endinterface
