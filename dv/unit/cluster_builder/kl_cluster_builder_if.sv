interface kl_cluster_builder_if (
    input logic clk
);
  import kl_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned QUARTERS = 4;

  logic rst_n;

  // cluster load
  logic clear;
  logic load_ready;
  logic position_valid;
  logic [6:0] position_beat;
  logic [LANES-1:0] position_mask;
  logic [LANES-1:0] position_present;
  result_t [LANES-1:0] position_result;
  logic child_valid;
  logic [5:0] child_beat;
  logic [LANES-1:0] child_mask;
  logic [LANES-1:0] child_present;
  node_ptr_t [LANES-1:0] child_node;

  // expansion and analysis
  logic start_valid;
  logic start_ready;
  logic start_header_valid;
  result_t start_header_result;
  logic result_valid;
  logic [9:0] result_entries;
  node_format_e result_format;
  logic [4:0] result_run_lines;
  logic result_capacity;
  logic result_error;
  logic result_leaf;
  logic [ENTRIES_PER_LINE-1:0] result_leaf_lines;

  // emission
  logic emit_valid;
  logic emit_ready;
  logic emit_discard;
  logic [LINE_W-1:0] emit_line;
  logic [1:0] emit_quarter;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] emit_run_line;

  // ancestor copy
  logic copy_valid;
  logic copy_ready;
  logic copy_last;
  logic copy_fence;
  node_format_e copy_format;
  logic [1:0] copy_source_quarter;
  logic [1:0] copy_target_quarter;
  logic [STRIDE_BITS-1:0] copy_address;
  logic copy_remove;
  node_ptr_t copy_child;
  logic [LINE_W-1:0] copy_line;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] copy_run_line;
  logic [RUN_LINE_W-1:0] copy_data;
  logic [QUARTERS-1:0] copy_rerror;

  // copied lines
  logic copied_valid;
  logic copied_ready;
  logic copied_fence;
  logic [LINE_W-1:0] copied_number;
  logic [RUN_LINE_W-1:0] copied_data;
  logic [QUARTERS-1:0] copied_wmask;
  logic copied_last;
  logic copied_rebuild;

  // node lines
  logic line_valid;
  logic line_ready;
  logic line_fence;
  logic line_leaf;
  logic [LINE_W-1:0] line_number;
  logic [RUN_LINE_W-1:0] line_data;
  logic [QUARTERS-1:0] line_wmask;
  logic line_last;
  logic line_rebuild;

  logic ecc_corrected;
  logic ecc_uncorrectable;

endinterface
