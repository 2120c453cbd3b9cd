module kl_root_retire
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    localparam int unsigned RETIRE_UNITS = ROOT_FENCE_ENTRIES + 1,
    localparam int unsigned RETIRE_W = $clog2(RETIRE_UNITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // list of one job's units, the old root's or those of a root never published
    input  logic                                                i_load,
    input  logic      [          RETIRE_W-1:0]                  i_count,
    input  logic                                                i_deferred,
    input  logic                                                i_published,
    input  node_ptr_t                                           i_old_root,
    input  logic      [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] i_old_run_line,
    input  node_ptr_t                                           i_new_root,
    input  logic      [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] i_new_run_line,
    input  logic                                                i_walk,
    output logic                                                o_done,

    // staged units go to the vrf's chain
    output logic               o_push_valid,
    input  logic               i_push_ready,
    output logic [CLASS_W-1:0] o_push_class,
    output logic [ UNIT_W-1:0] o_push_unit,

    // the chain freed at commit
    input  logic               i_chain_free,
    input  logic               i_chain_unit_valid,
    output logic               o_chain_unit_ready,
    input  logic [CLASS_W-1:0] i_chain_unit_class,
    input  logic [ UNIT_W-1:0] i_chain_unit,
    input  logic               i_chain_unit_error,

    // an unused new quarter, freed at once
    input logic i_free_now,

    // allocator
    output logic               o_free_valid,
    input  logic               i_free_ready,
    output logic [CLASS_W-1:0] o_free_class,
    output logic [ UNIT_W-1:0] o_free_unit,
    output logic               o_free_deferred
);

  localparam logic [CLASS_W-1:0] CLASS_ROOT_QUARTER = root_class(CLASS_QUARTER);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_HALF = root_class(CLASS_HALF);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_LINE = root_class(CLASS_LINE);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_FENCE = root_class(CLASS_FENCE);

  logic [CLASS_W-1:0] retire_class_r[RETIRE_UNITS];
  logic [UNIT_W-1:0] retire_unit_r[RETIRE_UNITS];
  logic [RETIRE_W-1:0] retire_count_r;
  logic [RETIRE_W-1:0] retire_index_r;
  logic retire_deferred_r;
  logic retire_take;
  logic retire_done;
  logic free_valid;

  function automatic logic [CLASS_W-1:0] node_class(node_format_e format);
    case (format)
      FORMAT_QUARTER: return CLASS_ROOT_QUARTER;
      FORMAT_HALF: return CLASS_ROOT_HALF;
      FORMAT_LINE: return CLASS_ROOT_LINE;
      default: return CLASS_ROOT_FENCE;
    endcase
  endfunction

  // the list
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int unsigned i = 0; i < RETIRE_UNITS; i++) begin
        if (i_published) begin
          if (i == 0) begin
            retire_class_r[i] <= node_class(i_old_root.format);
            retire_unit_r[i]  <= node_unit(i_old_root);
          end else begin
            retire_class_r[i] <= CLASS_ROOT_LINE;
            retire_unit_r[i]  <= line_unit(LINE_W'(i_old_run_line[i-1]));
          end
        end else begin
          if (i == 0) begin
            retire_class_r[i] <= node_class(i_new_root.format);
            retire_unit_r[i]  <= node_unit(i_new_root);
          end else begin
            retire_class_r[i] <= CLASS_ROOT_LINE;
            retire_unit_r[i]  <= line_unit(LINE_W'(i_new_run_line[i-1]));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_count_r <= '0;
      retire_index_r <= '0;
      retire_deferred_r <= 1'b0;
    end else if (i_load) begin
      retire_count_r <= i_count;
      retire_index_r <= '0;
      retire_deferred_r <= i_deferred;
    end else if (retire_take) begin
      retire_index_r <= retire_index_r + RETIRE_W'(1);
    end
  end

  assign retire_take = i_walk && (retire_index_r != retire_count_r) &&
      (retire_deferred_r ? i_free_ready : i_push_ready);

  always_comb begin
    retire_done = 1'b0;
    if ((retire_index_r == retire_count_r) ||
        (retire_take && (retire_index_r + RETIRE_W'(1) == retire_count_r))) begin
      retire_done = 1'b1;
    end
  end

  assign o_done = retire_done;

  // chain pushes
  assign o_push_valid = i_walk && !retire_deferred_r && (retire_index_r != retire_count_r);
  assign o_push_class = retire_class_r[retire_index_r];
  assign o_push_unit = retire_unit_r[retire_index_r];

  // frees: retired units after the flip, the chain at commit, and an unused new quarter at once
  always_comb begin
    free_valid = 1'b0;
    o_free_class = retire_class_r[retire_index_r];
    o_free_unit = retire_unit_r[retire_index_r];
    o_free_deferred = 1'b1;
    o_chain_unit_ready = 1'b0;
    if (i_walk && retire_deferred_r) begin
      free_valid = retire_index_r != retire_count_r;
    end else if (i_chain_free) begin
      // a unit whose chain entry reads uncorrectable is dropped rather than freed blind
      free_valid = i_chain_unit_valid && !i_chain_unit_error;
      o_free_class = i_chain_unit_class;
      o_free_unit = i_chain_unit;
      o_chain_unit_ready = i_chain_unit_valid && (i_free_ready || i_chain_unit_error);
    end else if (i_free_now) begin
      free_valid = 1'b1;
      o_free_class = CLASS_ROOT_QUARTER;
      o_free_unit = node_unit(i_new_root);
      o_free_deferred = 1'b0;
    end
  end

  assign o_free_valid = free_valid && i_rst_n;

  // assertions
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(retire_count_r) <= RETIRE_UNITS);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_walk, i_chain_free, i_free_now}
  ));
`endif

endmodule
