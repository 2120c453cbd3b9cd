module kl_node_locks
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    parameter int unsigned ROWS  = CONTEXTS,
    parameter int unsigned ROW_W = CONTEXT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // first lock entered for a row at issue, and every lock of a row freed
    input logic                          i_take_valid,
    input logic       [       ROW_W-1:0] i_take_row,
    input node_path_t                    i_take_path,
    input logic       [NAME_LEVEL_W-1:0] i_take_level,
    input logic       [NAME_LEVEL_W-1:0] i_take_target,
    input logic       [  SEQUENCE_W-1:0] i_take_sequence,
    input logic       [        ROWS-1:0] i_release,

    // ancestor requests, held until granted
    input  logic [ROWS-1:0]                   i_ask_valid,
    input  logic [ROWS-1:0][NAME_LEVEL_W-1:0] i_ask_level,
    output logic [ROWS-1:0]                   o_grant,

    // first locks of the head and of the waiting candidate, against held and asked locks
    input  node_name_t i_head_name,
    input  node_name_t i_head_target,
    output logic       o_head_taken,
    input  node_name_t i_wait_name,
    input  node_name_t i_wait_target,
    output logic       o_wait_taken,

    output logic [ROWS-1:0] o_held
);

  node_path_t path_r[ROWS];
  logic [NAME_LEVELS-1:0] held_r[ROWS];
  logic [NAME_LEVELS-1:0] held_nxt[ROWS];
  logic [SEQUENCE_W-1:0] sequence_r[ROWS];
  logic [ROWS-1:0] active;
  logic [ROWS-1:0] blocked_r;
  logic [ROWS-1:0] blocked_nxt;
  logic [NAME_LEVELS-1:0] taken[ROWS];
  logic [NAME_LEVELS-1:0] targets[ROWS];
  logic [NAME_LEVEL_W-1:0] target_r[ROWS];
  logic [ROWS-1:0] head_rows;
  logic [ROWS-1:0] head_target_rows;
  logic [ROWS-1:0] wait_rows;
  logic [ROWS-1:0] wait_target_rows;

  // request under examination, chosen a cycle ahead
  logic choice_valid_r;
  logic [ROW_W-1:0] choice_row_r;
  logic examine;
  node_name_t ask_name;
  logic ask_held;
  logic grant;

  logic [ROWS-1:0] choosable;
  logic [ROWS-1:0][SEQUENCE_W-1:0] sequences;
  logic choice_valid;
  logic [ROW_W-1:0] choice_row;

  // Rows whose locks include the name. The vrf, family and address bytes are compared in groups,
  // a running AND over the groups gives the match up to each level, and the name's level selects
  // one lock bit.
  function automatic logic [ROWS-1:0] holders(node_name_t name, node_path_t path[ROWS],
                                              logic [NAME_LEVELS-1:0] locks[ROWS]);
    logic [ROWS-1:0] rows;
    logic [NAME_LEVELS-1:0] prefix;
    logic [PATH_BYTES-1:0] byte_equal;
    for (int unsigned r = 0; r < ROWS; r++) begin
      for (int unsigned b = 0; b < PATH_BYTES; b++) begin
        byte_equal[b] = (path[r].address[PATH_W-1-8*b-:8] == name.address[PATH_W-1-8*b-:8]);
      end
      prefix[0] = 1'b1;
      prefix[1] = (path[r].family == name.family) && byte_equal[0] && byte_equal[1];
      for (int unsigned l = 2; l < NAME_LEVELS; l++) prefix[l] = prefix[l-1] && byte_equal[l];
      rows[r] = (path[r].vrf == name.vrf) && locks[r][name.level] && prefix[name.level];
    end
    return rows;
  endfunction

  // held and asked levels of every row
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      active[r] = (held_r[r] != '0);
      taken[r]  = held_r[r];
      if (i_ask_valid[r]) taken[r][i_ask_level[r]] = 1'b1;
      targets[r] = '0;
      targets[r][target_r[r]] = active[r];
    end
  end

  assign o_held = active;

  // A change also waits for the changes of the cluster that holds its prefix, so that a change of a
  // cluster's full-length prefix, which locks the child below, keeps command order with them.
  assign head_rows = holders(i_head_name, path_r, taken);
  assign head_target_rows = holders(i_head_target, path_r, targets);
  assign wait_rows = holders(i_wait_name, path_r, taken);
  assign wait_target_rows = holders(i_wait_target, path_r, targets);
  assign o_head_taken = (head_rows != '0) || (head_target_rows != '0);
  assign o_wait_taken = (wait_rows != '0) || (wait_target_rows != '0);

  // Oldest request not blocked, left out while it is examined. A request whose node is held is
  // blocked until a lock is released, so that the others are examined meanwhile.
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      choosable[r] = i_ask_valid[r] && !blocked_r[r] &&
          !(choice_valid_r && (choice_row_r == ROW_W'(r)));
      sequences[r] = sequence_r[r];
    end
  end

  kl_oldest_choice #(
      .N      (ROWS),
      .INDEX_W(ROW_W)
  ) u_choice (
      .i_valid   (choosable),
      .i_sequence(sequences),
      .o_valid   (choice_valid),
      .o_index   (choice_row)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choice_valid_r <= 1'b0;
      choice_row_r   <= '0;
    end else begin
      choice_valid_r <= choice_valid;
      choice_row_r   <= choice_row;
    end
  end

  // examination of the chosen request against held locks only
  assign examine = choice_valid_r && i_ask_valid[choice_row_r];
  assign ask_name = '{
          vrf: path_r[choice_row_r].vrf,
          family: path_r[choice_row_r].family,
          level: i_ask_level[choice_row_r],
          address: path_r[choice_row_r].address
      };
  assign ask_held = |holders(ask_name, path_r, held_r);
  assign grant = examine && !ask_held;

  always_comb begin
    o_grant = '0;
    if (grant) o_grant[choice_row_r] = 1'b1;
  end

  // lock bits
  always_comb begin
    blocked_nxt = blocked_r;
    if (examine && ask_held) blocked_nxt[choice_row_r] = 1'b1;
    if (i_release != '0) blocked_nxt = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      held_nxt[r] = i_release[r] ? '0 : held_r[r];
      if (grant && (choice_row_r == ROW_W'(r))) held_nxt[r][i_ask_level[r]] = 1'b1;
      if (i_take_valid && (i_take_row == ROW_W'(r))) begin
        held_nxt[r] = '0;
        held_nxt[r][i_take_level] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
      for (int unsigned r = 0; r < ROWS; r++) held_r[r] <= '0;
    end else begin
      blocked_r <= blocked_nxt;
      for (int unsigned r = 0; r < ROWS; r++) held_r[r] <= held_nxt[r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take_valid) begin
      path_r[i_take_row] <= i_take_path;
      target_r[i_take_row] <= i_take_target;
      sequence_r[i_take_row] <= i_take_sequence;
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_take_free_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_valid |-> !active[i_take_row]);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~active) == '0);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  for (genvar r = 0; r < ROWS; r++) begin : g_row_assertions
    a_ask_from_holder :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ask_valid[r] |-> active[r]);

    // a request names a level above every lock the row holds, and never the root level
    a_ask_above :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ask_valid[r] |-> ((i_ask_level[r] != '0) &&
                          ((held_r[r] & ((NAME_LEVELS'(2) << i_ask_level[r]) - 1'b1)) == '0)));

    a_ask_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ask_valid[r] && !o_grant[r] && !i_release[r]) |=>
        (i_ask_valid[r] && $stable(
        i_ask_level[r]
    )));
  end

  // no two rows hold one name
  logic clash;

  always_comb begin
    clash = 1'b0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      for (int unsigned l = 0; l < NAME_LEVELS; l++) begin
        if (held_r[r][l] && ($countones(
                holders(
                    node_name(
                        path_r[r].vrf, path_r[r].family, NAME_LEVEL_W'(l), path_r[r].address
                    ),
                    path_r,
                    held_r
                )
            ) > 1)) begin
          clash = 1'b1;
        end
      end
    end
  end

  a_names_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clash);
`endif

endmodule
