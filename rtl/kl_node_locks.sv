module kl_node_locks
  import kl_update_pkg::*;
#(
    parameter int unsigned ROWS  = CONTEXTS,
    parameter int unsigned ROW_W = CONTEXT_W,
    parameter int unsigned KEY_W = LOCK_KEY_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // a lock entered for a row, and every lock of a row freed
    input logic             i_take_valid,
    input logic [ROW_W-1:0] i_take_row,
    input logic [KEY_W-1:0] i_take_key,
    input logic [ ROWS-1:0] i_release,

    // a lock moved to another row, its key unchanged
    input logic             i_move_valid,
    input logic [ROW_W-1:0] i_move_from,
    input logic [ROW_W-1:0] i_move_to,

    // compare ports
    input  logic [KEY_W-1:0] i_head_key,
    output logic             o_head_held,
    input  logic [KEY_W-1:0] i_wait_key,
    output logic             o_wait_held,

    output logic [ROWS-1:0] o_held
);

  logic [ROWS-1:0] held_r;
  logic [ROWS-1:0] held_nxt;
  logic [KEY_W-1:0] key_r[ROWS];
  logic [ROWS-1:0] head_match;
  logic [ROWS-1:0] wait_match;

  // compares
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      head_match[r] = held_r[r] && (key_r[r] == i_head_key);
      wait_match[r] = held_r[r] && (key_r[r] == i_wait_key);
    end
  end

  assign o_head_held = |head_match;
  assign o_wait_held = |wait_match;
  assign o_held = held_r;

  // held bits
  always_comb begin
    held_nxt = held_r & ~i_release;
    if (i_move_valid) begin
      held_nxt[i_move_from] = 1'b0;
      held_nxt[i_move_to]   = 1'b1;
    end
    if (i_take_valid) held_nxt[i_take_row] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take_valid) key_r[i_take_row] <= i_take_key;
    if (i_move_valid) key_r[i_move_to] <= key_r[i_move_from];
  end

  // assertions
`ifndef SYNTHESIS
  a_take_free_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_valid |-> !held_r[i_take_row]);

  a_move_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_move_valid |-> held_r[i_move_from] && !held_r[i_move_to] && !i_release[i_move_from] &&
      !(i_take_valid && (i_take_row == i_move_to)));

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~held_r) == '0);

  for (genvar r = 0; r < ROWS; r++) begin : g_row_assertions
    for (genvar s = r + 1; s < ROWS; s++) begin : g_pair
      a_keys_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (held_r[r] && held_r[s]) |-> (key_r[r] != key_r[s]));
    end
  end
`endif

endmodule
