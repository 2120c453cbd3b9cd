module kl_cluster_copy
  import kl_pkg::*;
#(
    localparam int unsigned QUARTERS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // source line, taken when i_accept is high
    input logic                                         i_accept,
    input logic                                         i_last,
    input logic                                         i_fence,
    input logic      [        QUARTERS-1:0]             i_used,
    input logic      [     STRIDE_BITS-1:0]             i_address,
    input logic                                         i_remove,
    input node_ptr_t                                    i_child,
    input logic      [ENTRIES_PER_LINE-1:0][LINE_W-1:0] i_run_line,
    input logic      [      RUN_LINE_W-1:0]             i_data,
    input logic      [        QUARTERS-1:0]             i_rerror,

    // copied line in the source quarters, and the node's verdict with its last line
    output logic [RUN_LINE_W-1:0] o_data,
    output logic                  o_rebuild
);

  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / QUARTERS;

  // child entry of the address
  logic [ENTRIES_PER_LINE-1:0] match;
  logic [RUN_LINE_W-1:0] replaced;
  walk_fence_line_t fence_line;

  for (genvar i = 0; i < ENTRIES_PER_LINE; i++) begin : g_entry
    walk_entry_t entry;
    walk_entry_t entry_out;

    assign entry = walk_entry_t'(i_data[WALK_ENTRY_W*i+:WALK_ENTRY_W]);
    // a child with leaf keeps its kind, and its leaf line is copied outside the builder
    assign match[i] = !i_fence && i_used[i/ENTRIES_PER_QUARTER] &&
        ((entry.kind == ENTRY_CHILD) || (entry.kind == ENTRY_CHILD_LEAF)) &&
        (entry.boundary == i_address);

    always_comb begin
      entry_out = i_used[i/ENTRIES_PER_QUARTER] ? entry : '0;
      if (match[i] && !i_remove) entry_out.payload = i_child;
    end

    assign replaced[WALK_ENTRY_W*i+:WALK_ENTRY_W] = entry_out;
  end

  // the fence line points at the new run lines
  always_comb begin
    fence_line = walk_fence_line_t'(i_data);
    for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
      if (fence_line.entry[j].valid) fence_line.entry[j].line = i_run_line[j];
    end
  end

  assign o_data = i_fence ? fence_line : replaced;

  // node status over its lines
  logic found_r;
  logic duplicate_r;
  logic error_r;
  logic line_found;
  logic found_total;
  logic duplicate_total;
  logic error_total;

  assign line_found = (match != '0);
  assign found_total = found_r || line_found;
  assign duplicate_total = duplicate_r || ((match & (match - 1'b1)) != '0) ||
      (found_r && line_found);
  assign error_total = error_r || ((i_rerror & i_used) != '0);

  // a removed child may leave a run that merges with its neighbours, or a full-length leaf that
  // sat in the child's header, so removal is always answered with a rebuild from the record
  assign o_rebuild = i_last && (error_total || duplicate_total || !found_total || i_remove);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r <= 1'b0;
      duplicate_r <= 1'b0;
      error_r <= 1'b0;
    end else if (i_accept) begin
      found_r <= found_total && !i_last;
      duplicate_r <= duplicate_total && !i_last;
      error_r <= error_total && !i_last;
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_status_clear_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept && i_last |=> !found_r && !duplicate_r && !error_r);

  a_fence_line_matches_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fence |-> (match == '0));

  a_accept_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_accept));

  a_source_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> !$isunknown(
      {i_last, i_fence, i_used, i_address, i_remove, i_rerror}
  ));
`endif

endmodule
