module kl_record_clients
  import kl_record_pkg::*;
#(
    parameter  int unsigned NUM_CLIENTS = 9,
    parameter  int unsigned RECORD_W    = 20,
    localparam int unsigned CLIENT_W    = RECORD_CLIENT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // client requests
    input  logic       [NUM_CLIENTS-1:0]                    i_request_valid,
    output logic       [NUM_CLIENTS-1:0]                    o_request_ready,
    input  record_op_e [NUM_CLIENTS-1:0]                    i_request_op,
    input  logic       [NUM_CLIENTS-1:0][     RECORD_W-1:0] i_request_record,
    input  logic       [NUM_CLIENTS-1:0]                    i_request_new,
    input  logic       [NUM_CLIENTS-1:0][RECORD_SLOT_W-1:0] i_request_slot,
    input  logic       [NUM_CLIENTS-1:0][       BEAT_W-1:0] i_request_beat,
    input  logic       [NUM_CLIENTS-1:0][       BEAT_W-1:0] i_request_last,
    input  logic       [NUM_CLIENTS-1:0][  BEAT_DATA_W-1:0] i_request_data,
    input  logic       [NUM_CLIENTS-1:0][   BEAT_WORDS-1:0] i_request_strobe,

    // selected client's request
    output logic                           o_exec_request,
    output logic       [     CLIENT_W-1:0] o_exec_client,
    output record_op_e                     o_exec_op,
    output logic       [     RECORD_W-1:0] o_exec_record,
    output logic                           o_exec_new,
    output logic       [RECORD_SLOT_W-1:0] o_exec_slot,
    output logic       [       BEAT_W-1:0] o_exec_beat,
    output logic       [       BEAT_W-1:0] o_exec_last,
    output logic       [  BEAT_DATA_W-1:0] o_exec_data,
    output logic       [   BEAT_WORDS-1:0] o_exec_strobe,
    output logic       [GROUP_COUNT_W-1:0] o_exec_fetch_group,
    output logic                           o_exec_failed,
    output logic                           o_exec_stream,

    // execute stage outcome
    input logic                     i_exec_live,
    input logic                     i_exec_advance,
    input logic                     i_exec_done,
    input logic                     i_exec_wait,
    input logic [GROUP_COUNT_W-1:0] i_exec_fetch_group,

    // events that end a wait or a request
    input logic                     i_wake_all,
    input logic                     i_fill_valid,
    input logic                     i_fill_error,
    input logic                     i_fill_attached,
    input logic [     CLIENT_W-1:0] i_fill_client,
    input logic [RECORD_SLOT_W-1:0] i_fill_slot,
    input logic                     i_final,
    input logic                     i_drop,
    input logic                     i_kill,
    input logic [     CLIENT_W-1:0] i_reply_client,
    input logic [       BEAT_W-1:0] i_drop_beat,

    // summaries
    output logic o_open_waiting,
    output logic o_idle,
    output logic o_fetch_fatal
);

  localparam logic [NUM_CLIENTS-1:0] CLIENT_ONE = 1;
  localparam logic [NUM_CLIENTS-1:0] CLIENT_TWO = 2;
  localparam logic [ATTEMPT_W-1:0] LAST_ATTEMPT = ATTEMPT_W'(WRITE_ATTEMPTS - 1);

  function automatic logic [CLIENT_W-1:0] lowest_client(input logic [NUM_CLIENTS-1:0] clients);
    lowest_client = '0;
    for (int unsigned k = NUM_CLIENTS; k > 0; k--) begin
      if (clients[k-1]) lowest_client = CLIENT_W'(k - 1);
    end
  endfunction

  logic running_r;

  // request state
  logic [NUM_CLIENTS-1:0] accept;
  logic [NUM_CLIENTS-1:0] busy_r;
  logic [NUM_CLIENTS-1:0] busy_nxt;
  logic [NUM_CLIENTS-1:0] waiting_r;
  logic [NUM_CLIENTS-1:0] waiting_nxt;
  logic [NUM_CLIENTS-1:0] issued_r;
  logic [NUM_CLIENTS-1:0] issued_nxt;
  logic [NUM_CLIENTS-1:0] failed_r;
  logic [NUM_CLIENTS-1:0] failed_nxt;
  logic [NUM_CLIENTS-1:0] failed_set;
  logic [NUM_CLIENTS-1:0] refetch_set;
  logic [NUM_CLIENTS-1:0] fetch_fatal;
  logic [ATTEMPT_W-1:0] attempts_r[NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] wake;
  logic [NUM_CLIENTS-1:0] opening;

  // request fields
  record_op_e op_r[NUM_CLIENTS];
  logic [RECORD_W-1:0] record_r[NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] create_r;
  logic [RECORD_SLOT_W-1:0] slot_r[NUM_CLIENTS];
  logic [BEAT_W-1:0] cursor_r[NUM_CLIENTS];
  logic [BEAT_W-1:0] cursor_nxt[NUM_CLIENTS];
  logic [BEAT_W-1:0] last_r[NUM_CLIENTS];
  logic [GROUP_COUNT_W-1:0] fetch_group_r[NUM_CLIENTS];
  logic [GROUP_COUNT_W-1:0] fetch_group_nxt[NUM_CLIENTS];
  logic [BEAT_DATA_W-1:0] data_r[NUM_CLIENTS];
  logic [BEAT_WORDS-1:0] strobe_r[NUM_CLIENTS];

  // selection
  logic [NUM_CLIENTS-1:0] eligible;
  logic [NUM_CLIENTS-1:0] eligible_ahead;
  logic [CLIENT_W-1:0] select_pick;
  logic select_valid_r;
  logic [CLIENT_W-1:0] select_client_r;
  logic [CLIENT_W-1:0] select_pointer_r;
  logic stream_keep;
  logic stream_r;

  // requests
  assign o_request_ready = running_r ? ~busy_r : '0;
  assign accept = i_request_valid & o_request_ready;

  // selection, round robin
  assign eligible = busy_r & ~waiting_r & ~issued_r;
  assign eligible_ahead = eligible & ~((CLIENT_TWO << select_pointer_r) - CLIENT_ONE);

  // A read that has just returned a beat and has more to go keeps the execute stage, so a span
  // of cached beats streams at one beat per cycle.
  assign stream_keep = i_exec_live && i_exec_advance && !i_exec_done
      && (op_r[select_client_r] == RECORD_READ);

  always_comb begin
    if (stream_keep) begin
      select_pick = select_client_r;
    end else if (eligible_ahead != '0) begin
      select_pick = lowest_client(eligible_ahead);
    end else begin
      select_pick = lowest_client(eligible);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r   <= 1'b0;
      select_client_r  <= '0;
      select_pointer_r <= '0;
      stream_r         <= 1'b0;
    end else begin
      select_valid_r  <= eligible != '0;
      select_client_r <= select_pick;
      if (eligible != '0) select_pointer_r <= select_pick;
      stream_r <= stream_keep;
    end
  end

  assign o_exec_request = select_valid_r && eligible[select_client_r]
      && !(i_kill && (i_reply_client == select_client_r));
  assign o_exec_client = select_client_r;
  assign o_exec_op = op_r[select_client_r];
  assign o_exec_record = record_r[select_client_r];
  assign o_exec_new = create_r[select_client_r];
  assign o_exec_slot = slot_r[select_client_r];
  assign o_exec_beat = cursor_r[select_client_r];
  assign o_exec_last = last_r[select_client_r];
  assign o_exec_data = data_r[select_client_r];
  assign o_exec_strobe = strobe_r[select_client_r];
  assign o_exec_fetch_group = fetch_group_r[select_client_r];
  assign o_exec_failed = failed_r[select_client_r];
  assign o_exec_stream = stream_r;

  // summaries
  always_comb begin
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      opening[k] = op_r[k] == RECORD_OPEN;
    end
  end

  assign o_open_waiting = (busy_r & waiting_r & opening) != '0;
  assign o_idle = busy_r == '0;

  // request state
  // A write never fails on a host read error, because it may carry a change that is already
  // published. Its fetch of the old beat is tried again, and a persistent error is fatal.
  always_comb begin
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      refetch_set[k] = i_fill_valid && i_fill_error && i_fill_attached
          && (i_fill_client == CLIENT_W'(k)) && (op_r[k] == RECORD_WRITE);
      failed_set[k] = i_fill_valid && i_fill_error && i_fill_attached
          && (i_fill_client == CLIENT_W'(k)) && (op_r[k] != RECORD_WRITE);
      fetch_fatal[k] = refetch_set[k] && (attempts_r[k] == LAST_ATTEMPT);
      wake[k] = i_wake_all || failed_set[k] || (i_fill_valid && (slot_r[k] == i_fill_slot));
    end
  end

  assign o_fetch_fatal = fetch_fatal != '0;

  always_comb begin
    busy_nxt = busy_r;
    issued_nxt = issued_r;
    failed_nxt = failed_r | failed_set;
    waiting_nxt = waiting_r;
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      cursor_nxt[k] = cursor_r[k];
      fetch_group_nxt[k] = fetch_group_r[k];
    end

    if (i_exec_live) begin
      if (i_exec_advance) cursor_nxt[select_client_r] = o_exec_beat + 1'b1;
      if (i_exec_done) issued_nxt[select_client_r] = 1'b1;
      if (i_exec_wait) waiting_nxt[select_client_r] = 1'b1;
      fetch_group_nxt[select_client_r] = i_exec_fetch_group;
    end

    // a wake in the same cycle wins, because the condition waited on may just have changed
    waiting_nxt = waiting_nxt & ~wake;

    if (i_final) busy_nxt[i_reply_client] = 1'b0;

    if (i_drop) begin
      cursor_nxt[i_reply_client]  = i_drop_beat;
      issued_nxt[i_reply_client]  = 1'b0;
      waiting_nxt[i_reply_client] = 1'b0;
    end

    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      if (accept[k]) begin
        busy_nxt[k] = 1'b1;
        issued_nxt[k] = 1'b0;
        failed_nxt[k] = 1'b0;
        waiting_nxt[k] = 1'b0;
        cursor_nxt[k] = i_request_beat[k];
        fetch_group_nxt[k] = GROUP_COUNT_W'(i_request_beat[k][BEAT_W-1:POSITION_W]) + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      busy_r <= '0;
      issued_r <= '0;
      failed_r <= '0;
      waiting_r <= '0;
    end else begin
      running_r <= 1'b1;
      busy_r <= busy_nxt;
      issued_r <= issued_nxt;
      failed_r <= failed_nxt;
      waiting_r <= waiting_nxt;
    end
  end

  // request fields are qualified by busy_r
  // write fetch attempts
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      if (!i_rst_n || accept[k]) begin
        attempts_r[k] <= '0;
      end else if (refetch_set[k] && (attempts_r[k] != LAST_ATTEMPT)) begin
        attempts_r[k] <= attempts_r[k] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      cursor_r[k] <= cursor_nxt[k];
      fetch_group_r[k] <= fetch_group_nxt[k];
      if (accept[k]) begin
        op_r[k] <= i_request_op[k];
        record_r[k] <= i_request_record[k];
        create_r[k] <= i_request_new[k];
        slot_r[k] <= i_request_slot[k];
        last_r[k] <= i_request_last[k];
        data_r[k] <= i_request_data[k];
        strobe_r[k] <= i_request_strobe[k];
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_clients :
  assert property (@(posedge i_clk) NUM_CLIENTS <= MAX_RECORD_CLIENTS);

  for (genvar k = 0; k < NUM_CLIENTS; k++) begin : g_client_checks
    a_read_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept[k] && (i_request_op[k] == RECORD_READ) |-> i_request_beat[k] <= i_request_last[k]);

    a_request_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request_valid[k] |-> !$isunknown(
        i_request_op[k]
    ));
  end

  a_final_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_final |-> busy_r[i_reply_client]);

  a_stream_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_keep |-> eligible[select_client_r]);

  a_exec_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_exec_live |-> busy_r[select_client_r] && !issued_r[select_client_r]);
`endif

endmodule
