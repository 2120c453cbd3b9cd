module kl_root_lines
  import kl_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_root_pkg::RUN_COUNT_W;
#(
    parameter  int unsigned ROOT_RUN_LINES   = 16384,
    localparam int unsigned RUN_LINE_COUNT_W = $clog2(ROOT_FENCE_ENTRIES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // reservation of the units of the largest root a job can build, or of the exact units
    input  logic                                               i_reserve_bound,
    input  logic         [     RUN_COUNT_W-1:0]                i_bound_runs,
    input  node_format_e                                       i_builder_format,
    input  logic         [RUN_LINE_COUNT_W-1:0]                i_builder_run_lines,
    output logic         [     NUM_CLASSES-1:0][RESERVE_W-1:0] o_reserve_count,
    input  logic                                               i_return_all,
    output logic         [     NUM_CLASSES-1:0][RESERVE_W-1:0] o_return_count,

    // allocation of the new root's units
    input  logic                                                   i_alloc_start,
    input  logic                                                   i_alloc,
    input  node_format_e                                           i_new_format,
    input  logic         [  RUN_LINE_COUNT_W-1:0]                  i_new_lines,
    output logic                                                   o_alloc_done,
    output node_ptr_t                                              o_new_root,
    output logic         [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] o_new_run_line,
    input  logic         [       NUM_CLASSES-1:0]                  i_unit_valid,
    input  logic         [       NUM_CLASSES-1:0][     UNIT_W-1:0] i_unit,
    output logic         [       NUM_CLASSES-1:0]                  o_alloc,

    // node lines from the builder
    input logic                       i_line_write,
    input logic                       i_line_fence,
    input logic [    ROOT_LINE_W-1:0] i_line_number,
    input logic [ROOT_RUN_LINE_W-1:0] i_line_data,
    input logic [                3:0] i_line_wmask,
    input logic [                3:0] i_line_poison,

    // pending descriptors
    input logic                    i_descriptor,
    input logic        [VRF_W+1:0] i_descriptor_addr,
    input descriptor_t             i_descriptor_data,
    input logic                    i_descriptor_poison,

    // write-slot scheduler node port
    output logic          o_node_valid,
    input  logic          i_node_ready,
    output slot_request_t o_node_req,
    output logic          o_node_take,
    output logic          o_node_busy
);

  localparam int unsigned LINE_INDEX_W = $clog2(ROOT_FENCE_ENTRIES);
  localparam int unsigned WORD_INDEX_W = $clog2(ENTRIES_PER_LINE);
  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / 4;
  localparam logic [CLASS_W-1:0] CLASS_ROOT_QUARTER = root_class(CLASS_QUARTER);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_HALF = root_class(CLASS_HALF);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_LINE = root_class(CLASS_LINE);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_FENCE = root_class(CLASS_FENCE);

  logic main_needed_r;
  logic [RUN_LINE_COUNT_W-1:0] lines_left_r;
  logic [LINE_INDEX_W-1:0] line_slot_r;
  node_ptr_t new_root_r;
  logic [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] new_run_line_r;
  logic [CLASS_W-1:0] main_class;
  node_ptr_t main_node;
  logic [NUM_CLASSES-1:0] alloc;
  logic node_valid_r;
  slot_request_t node_req_r;
  logic node_take;
  logic descriptor_sent_r;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] bound_count;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] exact_count;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] used_count;

  function automatic logic [CLASS_W-1:0] node_class(node_format_e format);
    case (format)
      FORMAT_QUARTER: return CLASS_ROOT_QUARTER;
      FORMAT_HALF: return CLASS_ROOT_HALF;
      FORMAT_LINE: return CLASS_ROOT_LINE;
      default: return CLASS_ROOT_FENCE;
    endcase
  endfunction

  function automatic logic [NUM_CLASSES-1:0][RESERVE_W-1:0] root_units(
      node_format_e format, logic [RUN_LINE_COUNT_W-1:0] lines);
    logic [NUM_CLASSES-1:0][RESERVE_W-1:0] count;
    count = '0;
    if (format == FORMAT_FENCE) begin
      count[CLASS_ROOT_FENCE] = RESERVE_W'(1);
      count[CLASS_ROOT_LINE]  = RESERVE_W'(lines);
    end else begin
      count[node_class(format)] = RESERVE_W'(1);
    end
    return count;
  endfunction

  // Reservation. The bound holds one unit of every node size up to that of the largest root,
  // because a group that merges runs can end in any smaller format.
  always_comb begin
    bound_count = '0;
    bound_count[CLASS_ROOT_QUARTER] = RESERVE_W'(1);
    if (i_bound_runs > RUN_COUNT_W'(ENTRIES_PER_QUARTER)) begin
      bound_count[CLASS_ROOT_HALF] = RESERVE_W'(1);
    end
    if (i_bound_runs > RUN_COUNT_W'(ENTRIES_PER_LINE)) begin
      bound_count[CLASS_ROOT_FENCE] = RESERVE_W'(1);
      bound_count[CLASS_ROOT_LINE] = RESERVE_W'((i_bound_runs + RUN_COUNT_W'(ENTRIES_PER_LINE - 1)) >>
          WORD_INDEX_W);
    end else if (i_bound_runs > RUN_COUNT_W'(2 * ENTRIES_PER_QUARTER)) begin
      bound_count[CLASS_ROOT_LINE] = RESERVE_W'(1);
    end
  end

  assign exact_count = root_units(i_builder_format, i_builder_run_lines);

  assign o_reserve_count = i_reserve_bound ? bound_count : exact_count;

  // what the bound holds beyond the new root's units goes back at allocation, all of it on failure
  always_comb begin
    used_count = i_return_all ? '0 : root_units(i_new_format, i_new_lines);
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      o_return_count[c] = bound_count[c] - used_count[c];
    end
  end

  // allocation
  assign main_class = node_class(i_new_format);

  assign main_node  = unit_node(i_new_format, i_unit[main_class]);

  always_comb begin
    alloc = '0;
    if (i_alloc) begin
      if (main_needed_r) alloc[main_class] = i_unit_valid[main_class];
      if (lines_left_r != '0) alloc[CLASS_ROOT_LINE] = i_unit_valid[CLASS_ROOT_LINE];
    end
  end

  assign o_alloc = alloc;

  always_ff @(posedge i_clk) begin
    if (i_alloc_start) begin
      main_needed_r <= 1'b1;
      lines_left_r  <= (i_new_format == FORMAT_FENCE) ? i_new_lines : '0;
      line_slot_r   <= '0;
    end else if (i_alloc) begin
      if (alloc[main_class] && main_needed_r) begin
        main_needed_r <= 1'b0;
        new_root_r <= main_node;
        if (i_new_format != FORMAT_FENCE) new_run_line_r[0] <= main_node.line[ROOT_LINE_W-1:0];
      end
      if ((lines_left_r != '0) && alloc[CLASS_ROOT_LINE]) begin
        lines_left_r <= lines_left_r - RUN_LINE_COUNT_W'(1);
        line_slot_r <= line_slot_r + LINE_INDEX_W'(1);
        new_run_line_r[line_slot_r] <= ROOT_LINE_W'(unit_line(i_unit[CLASS_ROOT_LINE]));
      end
    end
  end

  assign o_alloc_done = !main_needed_r && (lines_left_r == '0);
  assign o_new_root = new_root_r;
  assign o_new_run_line = new_run_line_r;

  // node port: run and fence lines of the new root, then the pending descriptors
  assign node_take = node_valid_r && i_node_ready;
  assign o_node_valid = node_valid_r && i_rst_n;
  assign o_node_req = node_req_r;
  assign o_node_take = node_take;
  assign o_node_busy = node_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_valid_r <= 1'b0;
    end else begin
      if (node_take) node_valid_r <= 1'b0;
      if (i_line_write) begin
        node_valid_r <= 1'b1;
        node_req_r <= '0;
        node_req_r.memory <= i_line_fence ? SLOT_MEM_ROOT_FENCE : SLOT_MEM_ROOT_RUN;
        node_req_r.write <= 1'b1;
        node_req_r.addr <= SLOT_ADDR_W'(i_line_number);
        node_req_r.wmask <= SLOT_WORDS'(i_line_wmask);
        node_req_r.poison <= SLOT_WORDS'(i_line_poison);
        node_req_r.wdata <= SLOT_DATA_W'(i_line_data);
      end else if (i_descriptor && !node_valid_r && !descriptor_sent_r) begin
        node_valid_r <= 1'b1;
        node_req_r <= '0;
        node_req_r.memory <= SLOT_MEM_DESCRIPTOR;
        node_req_r.write <= 1'b1;
        node_req_r.addr <= SLOT_ADDR_W'(i_descriptor_addr);
        node_req_r.wmask <= SLOT_WORDS'(1);
        node_req_r.poison <= SLOT_WORDS'(i_descriptor_poison);
        node_req_r.wdata <= SLOT_DATA_W'(i_descriptor_data);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_descriptor) descriptor_sent_r <= 1'b0;
    else if (node_take) descriptor_sent_r <= 1'b0;
    else if (!node_valid_r) descriptor_sent_r <= 1'b1;
  end

  // assertions
`ifndef SYNTHESIS
  a_node_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_node_valid && !i_node_ready |=> o_node_valid && $stable(
      o_node_req
  ));

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_alloc & ~i_unit_valid) == '0);

  a_line_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_write |-> !node_valid_r);

  // a pool unit names a root run line, with the quarter bits its size allows
  function automatic logic pool_unit(logic [UNIT_W-1:0] unit, logic [1:0] quarter_bits);
    return (32'(unit >> 2) < ROOT_RUN_LINES) && ((unit[1:0] & ~quarter_bits) == '0);
  endfunction

  a_quarter_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc[CLASS_ROOT_QUARTER] |-> pool_unit(
      i_unit[CLASS_ROOT_QUARTER], 2'b11
  ));

  a_half_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc[CLASS_ROOT_HALF] |-> pool_unit(
      i_unit[CLASS_ROOT_HALF], 2'b10
  ));

  a_line_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc[CLASS_ROOT_LINE] |-> pool_unit(
      i_unit[CLASS_ROOT_LINE], 2'b00
  ));
`endif

endmodule
