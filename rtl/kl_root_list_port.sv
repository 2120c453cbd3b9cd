module kl_root_list_port
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_update_pkg::*;
#(
    localparam int unsigned MAX_RUNS = ROOT_MAX_RUNS,
    localparam int unsigned RUN_COUNT_W = $clog2(MAX_RUNS + 1),
    localparam int unsigned RUN_LINE_COUNT_W = $clog2(ROOT_FENCE_ENTRIES + 1),
    localparam int unsigned WORD_INDEX_W = $clog2(ENTRIES_PER_LINE),
    localparam int unsigned LINE_INDEX_W = $clog2(ROOT_FENCE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // publisher phase
    input logic i_idle,
    input logic i_open,
    input logic i_load,
    input logic i_emit,
    input logic i_close,

    // current list
    input logic [      VRF_W-1:0] i_vrf,
    input logic                   i_family,
    input logic [RUN_COUNT_W-1:0] i_runs,
    input logic                   i_direct,

    // new list, line by line from the builder
    input  node_format_e                                           i_new_format,
    input  logic         [       RUN_COUNT_W-1:0]                  i_new_runs,
    input  logic         [  RUN_LINE_COUNT_W-1:0]                  i_new_lines,
    input  logic         [                   1:0]                  i_new_quarter,
    input  logic         [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] i_new_run_line,
    input  logic         [         ROOT_BITS-1:0]                  i_edit_first,
    input  logic                                                   i_line_valid,
    output logic                                                   o_line_ready,
    input  logic                                                   i_line_fence,
    input  logic         [   ROOT_RUN_LINE_W-1:0]                  i_line_data,
    input  logic                                                   i_line_last,
    input  logic                                                   i_drop_line,
    input  logic                                                   i_node_busy,
    output logic                                                   o_emit_done,
    output logic                                                   o_hold_valid,
    output logic                                                   o_free_now,
    input  logic                                                   i_free_ready,

    // list load into the builder, or into the drain for a capture
    output logic        o_load_valid,
    output root_entry_t o_load_entry,
    output logic        o_load_last,

    // run line numbers kept in the first beats
    output logic                    o_run_line_valid,
    output logic [LINE_INDEX_W-1:0] o_run_line_index,
    output logic [ ROOT_LINE_W-1:0] o_run_line,

    // outcome
    output logic    o_record_end,
    output logic    o_record_error,
    output status_e o_record_failure,
    output logic    o_write_failed,
    output status_e o_write_failure,

    // record agent client (run-list records)
    output logic                               o_record_valid,
    input  logic                               i_record_ready,
    output record_op_e                         o_record_op,
    output logic           [     RECORD_W-1:0] o_record_number,
    output logic                               o_record_new,
    output logic           [RECORD_SLOT_W-1:0] o_record_slot,
    output logic           [       BEAT_W-1:0] o_record_beat,
    output logic           [       BEAT_W-1:0] o_record_last,
    output logic           [  BEAT_DATA_W-1:0] o_record_data,
    output logic           [   BEAT_WORDS-1:0] o_record_strobe,
    input  logic                               i_record_rsp_valid,
    input  record_status_e                     i_record_rsp_status,
    input  logic           [RECORD_SLOT_W-1:0] i_record_rsp_slot,
    input  logic           [       BEAT_W-1:0] i_record_rsp_beat,
    // verilator lint_off UNUSEDSIGNAL
    // a beat holds a run and, in its first beats, a run line number
    input  logic           [  BEAT_DATA_W-1:0] i_record_rsp_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               i_record_rsp_last
);

  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / 4;
  localparam logic [RUN_COUNT_W-1:0] FIRST_RUNS = RUN_COUNT_W'(RECORD_BEATS);
  localparam logic [ROOT_BITS-1:0] FULL_RANGE = '1;
  localparam logic [BEAT_WORDS-1:0] ALL_WORDS = '1;

  function automatic status_e record_failure(record_status_e status);
    return (status == RECORD_HOST_ERROR) ? STATUS_HOST_MEMORY : STATUS_FATAL;
  endfunction

  // requests
  logic record_valid_r;
  record_op_e record_op_r;
  logic record_new_r;
  logic [BEAT_W-1:0] record_beat_r;
  logic [BEAT_W-1:0] record_last_r;
  logic [BEAT_DATA_W-1:0] record_data_r;
  logic record_busy_r;
  logic [RECORD_SLOT_W-1:0] record_slot_r;
  logic record_failed_r;
  status_e record_status_r;
  logic record_take;
  logic record_end;
  logic record_free;
  root_entry_t record_entry;
  logic opened_r;
  logic second_r;
  logic record_quiet_r;
  logic close_sent_r;
  logic end_pulse_r;
  logic access_valid;
  logic access_second;
  logic access_ready;
  logic read_issued_r;
  logic load_second_r;
  logic load_done_r;
  logic load_read_quiet;
  logic load_seen_r;

  // emission
  logic hold_valid_r;
  logic hold_last_r;
  logic [ROOT_RUN_LINE_W-1:0] hold_data_r;
  logic [LINE_INDEX_W-1:0] hold_line_r;
  logic [RUN_LINE_COUNT_W-1:0] hold_word_r;
  logic hold_records_r;
  logic [LINE_INDEX_W-1:0] emitted_r;
  logic emit_done_r;
  logic hold_done;
  logic [RUN_COUNT_W-1:0] hold_index;
  root_entry_t hold_entry;
  logic [1:0] hold_quarter;
  logic hold_write;
  logic free_now_r;
  logic line_take;


  assign o_record_valid = record_valid_r && i_rst_n;
  assign o_record_op = record_op_r;
  assign o_record_number = RECORD_W'(second_r ? RUN_LIST_SECOND_BASE : RUN_LIST_RECORD_BASE) +
      RECORD_W'({i_vrf, i_family});
  assign o_record_new = record_new_r;
  assign o_record_slot = record_slot_r;
  assign o_record_beat = record_beat_r;
  assign o_record_last = record_last_r;
  assign o_record_data = record_data_r;
  assign o_record_strobe = ALL_WORDS;
  assign record_take = record_valid_r && i_record_ready;
  assign record_end = i_record_rsp_valid && i_record_rsp_last;
  assign record_free = !record_busy_r && !record_valid_r;
  assign record_entry = i_record_rsp_data[ROOT_ENTRY_W-1:0];

  // emission of the new list into the records, run r in beat r mod 256 of record r / 256 and,
  // for a fence root, the run line numbers in bits 95:80 of the first record's first beats
  assign o_line_ready = i_emit && !hold_valid_r;
  assign line_take = i_line_valid && o_line_ready;
  assign hold_quarter = (i_new_format == FORMAT_FENCE) || (i_new_format == FORMAT_LINE) ? 2'd0 :
      i_new_quarter;
  assign hold_index = RUN_COUNT_W'({hold_line_r, hold_word_r[WORD_INDEX_W-1:0]});
  assign hold_entry = hold_data_r[(32'(hold_quarter)*ENTRIES_PER_QUARTER+
      32'(hold_word_r[WORD_INDEX_W-1:0]))*ROOT_ENTRY_W+:ROOT_ENTRY_W];
  assign hold_write = hold_records_r && (hold_index < i_new_runs) &&
      ((i_runs == '0) || (hold_entry.boundary >= i_edit_first) ||
      ((i_new_format == FORMAT_FENCE) && (hold_index < RUN_COUNT_W'(i_new_lines))));
  assign hold_done = !hold_records_r || (hold_word_r == RUN_LINE_COUNT_W'(ENTRIES_PER_LINE)) ||
      (hold_index >= i_new_runs);

  // Every read or write names the record it needs. When the other one is open, it is closed and
  // the needed one opened first, and the ends of those requests are not reported. The second
  // record is opened as a new record whenever the list had no run in it.
  always_comb begin
    access_valid  = 1'b0;
    access_second = 1'b0;
    if (i_load) begin
      access_valid  = (i_runs != '0) && !load_done_r && !read_issued_r;
      access_second = load_second_r;
    end else if (i_emit) begin
      access_valid  = hold_valid_r && !hold_done && hold_write && !record_failed_r;
      access_second = hold_index >= FIRST_RUNS;
    end
  end

  assign access_ready = access_valid && record_free && opened_r && (second_r == access_second);
  assign load_read_quiet = !load_second_r && (i_runs > FIRST_RUNS);

  always_ff @(posedge i_clk) begin
    end_pulse_r <= 1'b0;
    if (!i_rst_n) begin
      record_valid_r <= 1'b0;
      record_busy_r <= 1'b0;
      record_failed_r <= 1'b0;
      record_quiet_r <= 1'b0;
      opened_r <= 1'b0;
      second_r <= 1'b0;
      close_sent_r <= 1'b0;
      read_issued_r <= 1'b0;
      load_second_r <= 1'b0;
      load_done_r <= 1'b0;
      hold_valid_r <= 1'b0;
      hold_word_r <= '0;
      emitted_r <= '0;
      emit_done_r <= 1'b0;
      free_now_r <= 1'b0;
    end else begin
      if (record_take) begin
        record_valid_r <= 1'b0;
        record_busy_r  <= 1'b1;
      end
      if (record_end) begin
        record_busy_r <= 1'b0;
        if (record_op_r == RECORD_OPEN) begin
          record_slot_r <= i_record_rsp_slot;
          if (i_record_rsp_status != RECORD_OK) opened_r <= 1'b0;
        end
      end
      if (!i_load) begin
        read_issued_r <= 1'b0;
        load_second_r <= 1'b0;
        load_done_r   <= 1'b0;
      end
      if (!i_close) close_sent_r <= 1'b0;
      if (i_idle) begin
        record_failed_r <= 1'b0;
        opened_r <= 1'b0;
        second_r <= 1'b0;
        emitted_r <= '0;
        emit_done_r <= 1'b0;
      end

      // record switch
      if (access_valid && record_free && !(opened_r && (second_r == access_second))) begin
        record_valid_r <= 1'b1;
        record_quiet_r <= 1'b1;
        record_new_r   <= 1'b0;
        if (opened_r) begin
          record_op_r <= RECORD_CLOSE;
          opened_r <= 1'b0;
        end else begin
          record_op_r <= RECORD_OPEN;
          record_new_r <= access_second ? (i_runs <= FIRST_RUNS) : (i_runs == '0);
          opened_r <= 1'b1;
          second_r <= access_second;
        end
      end

      // open
      if (i_open && !opened_r && record_free) begin
        record_valid_r <= 1'b1;
        record_quiet_r <= 1'b0;
        record_op_r <= RECORD_OPEN;
        record_new_r <= i_runs == '0;
        opened_r <= 1'b1;
        second_r <= 1'b0;
      end

      // whole list for the builder, in one read per record
      if (i_load && access_ready) begin
        read_issued_r <= 1'b1;
        record_valid_r <= 1'b1;
        record_quiet_r <= load_read_quiet;
        record_op_r <= RECORD_READ;
        record_new_r <= 1'b0;
        record_beat_r <= '0;
        record_last_r <= load_second_r ? BEAT_W'(i_runs - FIRST_RUNS - RUN_COUNT_W'(1)) :
            load_read_quiet ? BEAT_W'(RECORD_BEATS - 1) : BEAT_W'(i_runs - RUN_COUNT_W'(1));
      end
      if (i_load && record_end) begin
        if ((i_record_rsp_status != RECORD_OK) || !record_quiet_r) begin
          load_done_r <= 1'b1;
        end else if (record_op_r == RECORD_READ) begin
          load_second_r <= 1'b1;
          read_issued_r <= 1'b0;
        end
      end

      // new list
      if (i_emit) begin
        if (line_take) begin
          hold_valid_r <= 1'b1;
          hold_last_r <= i_line_last;
          hold_data_r <= i_line_data;
          hold_line_r <= emitted_r;
          hold_word_r <= '0;
          hold_records_r <= !i_line_fence && !i_drop_line;
          if (!i_line_fence) emitted_r <= emitted_r + LINE_INDEX_W'(1);
          if (i_drop_line) free_now_r <= 1'b1;
        end else if (hold_valid_r && record_free) begin
          if (hold_done) begin
            if (!i_node_busy) begin
              hold_valid_r <= 1'b0;
              if (hold_last_r) emit_done_r <= 1'b1;
            end
          end else if (!hold_write || record_failed_r) begin
            hold_word_r <= hold_word_r + RUN_LINE_COUNT_W'(1);
          end else if (access_ready) begin
            record_valid_r <= 1'b1;
            record_quiet_r <= 1'b0;
            record_op_r <= RECORD_WRITE;
            record_new_r <= 1'b0;
            record_beat_r <= BEAT_W'(hold_index);
            record_data_r <= '0;
            record_data_r[ROOT_ENTRY_W-1:0] <= hold_entry;
            if ((i_new_format == FORMAT_FENCE) && (hold_index < RUN_COUNT_W'(i_new_lines))) begin
              record_data_r[ROOT_ENTRY_W+:ROOT_LINE_W] <=
                  i_new_run_line[hold_index[LINE_INDEX_W-1:0]];
            end
            hold_word_r <= hold_word_r + RUN_LINE_COUNT_W'(1);
          end
        end
        if (free_now_r && i_free_ready) free_now_r <= 1'b0;
      end

      // close whichever record is open, or report the end at once when none is
      if (i_close && record_free && !close_sent_r) begin
        close_sent_r <= 1'b1;
        if (opened_r) begin
          record_valid_r <= 1'b1;
          record_quiet_r <= 1'b0;
          record_op_r <= RECORD_CLOSE;
          record_new_r <= 1'b0;
          opened_r <= 1'b0;
        end else begin
          end_pulse_r <= 1'b1;
        end
      end

      // failed writes and record switches are collected and reported after the close
      if (record_end && i_emit && (i_record_rsp_status != RECORD_OK)) begin
        record_failed_r <= 1'b1;
        record_status_r <= record_failure(i_record_rsp_status);
      end
    end
  end

  // list load from the record, or the empty list of a new record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_load) load_seen_r <= 1'b0;
    else if (o_load_valid) load_seen_r <= !o_load_last;
  end

  always_comb begin
    o_load_valid = 1'b0;
    o_load_last  = 1'b0;
    o_load_entry = record_entry;
    if (i_load) begin
      if (i_runs == '0) begin
        o_load_valid = 1'b1;
        o_load_last  = 1'b1;
        o_load_entry = root_empty_run(i_direct);
      end else if (i_record_rsp_valid && record_busy_r &&
                   ((record_op_r == RECORD_READ) || (i_record_rsp_status != RECORD_OK))) begin
        o_load_valid = 1'b1;
        o_load_last  = i_record_rsp_last && (!record_quiet_r || (i_record_rsp_status != RECORD_OK));
        // A failed read ends the load with a pass run placed after every boundary so far, which
        // keeps the builder's list well formed, and the edit is then refused.
        if (i_record_rsp_status != RECORD_OK) begin
          o_load_entry = '0;
          o_load_entry.kind = ROOT_PASS;
          o_load_entry.boundary = load_seen_r ? FULL_RANGE : '0;
        end
      end
    end
  end

  // run line numbers
  assign o_run_line_valid = i_load && i_record_rsp_valid && record_busy_r &&
      (record_op_r == RECORD_READ) && !second_r && (i_record_rsp_beat < BEAT_W'(ROOT_FENCE_ENTRIES));
  assign o_run_line_index = i_record_rsp_beat[LINE_INDEX_W-1:0];
  assign o_run_line = i_record_rsp_data[ROOT_ENTRY_W+:ROOT_LINE_W];

  // outcome
  assign o_record_end = (record_end && (!record_quiet_r || (i_record_rsp_status != RECORD_OK))) ||
      end_pulse_r;
  assign o_record_error = record_end && (i_record_rsp_status != RECORD_OK);
  assign o_record_failure = record_failure(i_record_rsp_status);
  assign o_write_failed = record_failed_r;
  assign o_write_failure = record_status_r;
  assign o_emit_done = emit_done_r;
  assign o_hold_valid = hold_valid_r;
  assign o_free_now = free_now_r;

  // assertions
`ifndef SYNTHESIS
  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid && !i_record_ready |=> o_record_valid && $stable(
      {o_record_op, o_record_beat, o_record_last, o_record_data, o_record_new}
  ));

  a_record_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(record_valid_r && record_busy_r));

  a_one_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_idle, i_open, i_load, i_emit, i_close}
  ));
`endif

endmodule
