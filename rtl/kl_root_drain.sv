module kl_root_drain
  import kl_pkg::*;
  import kl_slot_pkg::*;
  import kl_root_pkg::*;
#(
    localparam int unsigned SLOTS = 2,
    localparam int unsigned SLOT_INDEX_W = 1,
    localparam int unsigned USED_W = ROOT_BITS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // overlay captured by the capture job, in boundary order
    input logic                            i_capture_start,
    input logic        [DIRECT_ROOT_W-1:0] i_capture_root,
    input logic        [  RUN_COUNT_W-1:0] i_capture_runs,
    input logic                            i_capture_valid,
    input root_entry_t                     i_capture_run,
    input logic                            i_capture_end,
    input logic                            i_capture_ok,

    // grace period of the last flip before the capture
    input logic   i_flip_valid,
    input epoch_t i_epoch,
    input logic   i_drain_epoch_valid,
    input epoch_t i_drain_epoch,

    // walk over the captured runs, again from i_resume on i_again, until i_release
    input  logic                     i_again,
    input  logic [    ROOT_BITS-1:0] i_resume,
    input  logic                     i_release,
    output logic                     o_walk_done,
    output logic                     o_walk_failed,
    output logic [DIRECT_ROOT_W-1:0] o_root,

    // direct roots whose entries are all empty, as far as the drain's writes tell
    output logic [NUM_DIRECT_ROOTS-1:0] o_root_clean,

    // write-slot scheduler, direct-root entries by read-modify-write
    output logic           o_drain_valid,
    input  logic           i_drain_ready,
    output slot_request_t  o_drain_req,
    input  logic           i_drain_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the first word of a response is a direct entry
    input  slot_response_t i_drain_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // entries read uncorrectable, for the rebuild
    output logic                        o_rebuild_valid,
    output logic        [ROOT_BITS-1:0] o_rebuild_entry,
    output root_entry_t                 o_rebuild_run,

    // entry errors, and errors of the captured runs
    output logic                 o_ecc_corrected,
    output logic                 o_ecc_uncorrectable,
    output logic [ROOT_BITS-1:0] o_ecc_entry,
    output logic                 o_run_ecc_corrected,
    output logic                 o_run_ecc_uncorrectable
);

  localparam logic [ROOT_BITS-1:0] FULL_RANGE = '1;

  typedef enum logic [2:0] {
    DRAIN_IDLE,
    DRAIN_CAPTURE,
    DRAIN_GRACE,
    DRAIN_WALK,
    DRAIN_DONE
  } drain_state_e;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_READ,
    SLOT_WRITE,
    SLOT_SENT
  } slot_state_e;

  drain_state_e state_r;
  logic [DIRECT_ROOT_W-1:0] root_r;
  logic [RUN_COUNT_W-1:0] runs_r;
  logic failed_r;

  // grace
  logic flip_drained_r;
  epoch_t flip_epoch_r;
  logic grace_done_r;
  epoch_t grace_epoch_r;

  // captured runs
  logic [RUN_COUNT_W-1:0] write_index_r;
  logic [RUN_COUNT_W-1:0] read_index_r;
  logic ram_read;
  logic [1:0] read_pipe_r;
  root_entry_t ram_entry;
  logic ram_corrected;
  logic ram_uncorrectable;
  logic walk_read;
  logic run_arrives;
  logic previous_valid_r;
  root_entry_t previous_r;
  logic walk_end;
  logic offer_load;
  root_entry_t offer_run;
  logic [ROOT_BITS-1:0] offer_end;

  // verilator lint_off UNUSEDSIGNAL
  // the boundary, kind and reserved bits of a run are not needed once it is taken
  root_entry_t run_r;
  // verilator lint_on UNUSEDSIGNAL
  logic offer_valid_r;
  root_entry_t offer_r;
  logic [ROOT_BITS-1:0] offer_end_r;
  logic active_r;
  logic [ROOT_BITS-1:0] next_r;
  logic [ROOT_BITS-1:0] end_r;
  logic run_take;

  // entries in flight
  slot_state_e slot_state_r[SLOTS];
  logic [ROOT_BITS-1:0] slot_entry_r[SLOTS];
  root_entry_t slot_run_r[SLOTS];
  direct_entry_t slot_data_r[SLOTS];
  logic [SLOTS-1:0] slot_poison_r;
  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] slot_write;
  logic [SLOT_INDEX_W-1:0] free_index;
  logic [SLOT_INDEX_W-1:0] write_index;
  logic [SLOT_INDEX_W-1:0] response_index;
  direct_entry_t response_entry;
  direct_entry_t response_new;
  logic response_error;
  logic apply_busy;

  // used entries per root
  logic [NUM_DIRECT_ROOTS-1:0][USED_W-1:0] used_r;
  logic [NUM_DIRECT_ROOTS-1:0] unknown_r;
  logic old_used;
  logic new_used;

  // request register
  logic request_valid_r;
  slot_request_t request_r;
  logic request_take;
  logic issue_write;
  logic issue_read;

  // drain sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= DRAIN_IDLE;
      failed_r <= 1'b0;
    end else begin
      case (state_r)
        DRAIN_IDLE: begin
          if (i_capture_start) begin
            state_r  <= DRAIN_CAPTURE;
            failed_r <= 1'b0;
          end
        end
        DRAIN_CAPTURE: begin
          if (i_capture_end) state_r <= i_capture_ok ? DRAIN_GRACE : DRAIN_IDLE;
        end
        DRAIN_GRACE: begin
          if (grace_done_r) state_r <= DRAIN_WALK;
        end
        DRAIN_WALK: begin
          if (walk_end) state_r <= DRAIN_DONE;
          if (run_arrives && ram_uncorrectable) failed_r <= 1'b1;
        end
        DRAIN_DONE: begin
          if (i_again) state_r <= DRAIN_WALK;
        end
        default: state_r <= DRAIN_IDLE;
      endcase
      if (i_release) state_r <= DRAIN_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_capture_start) begin
      root_r <= i_capture_root;
      runs_r <= i_capture_runs;
    end
  end

  // The captured runs were published by the last flip seen at the capture's end at the latest,
  // so once that flip's epoch drains no lookup can pair an older overlay with a drained entry.
  // Later flips do not move the target.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flip_drained_r <= 1'b1;
    else if (i_flip_valid) flip_drained_r <= 1'b0;
    else if (i_drain_epoch_valid && (i_drain_epoch == flip_epoch_r)) flip_drained_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_flip_valid) flip_epoch_r <= i_epoch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grace_done_r <= 1'b0;
    end else if ((state_r == DRAIN_CAPTURE) && i_capture_end) begin
      grace_done_r <= (flip_drained_r || (i_drain_epoch_valid && (i_drain_epoch == flip_epoch_r))) &&
          !i_flip_valid;
      grace_epoch_r <= i_flip_valid ? i_epoch : flip_epoch_r;
    end else if (i_drain_epoch_valid && (i_drain_epoch == grace_epoch_r)) begin
      grace_done_r <= 1'b1;
    end
  end

  // captured runs, written in order and read back one at a time
  assign walk_read = (state_r == DRAIN_WALK) && (read_pipe_r == '0) && !run_arrives &&
      (read_index_r != runs_r) && !offer_valid_r && !failed_r;
  assign ram_read = walk_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pipe_r <= '0;
    end else begin
      read_pipe_r <= {read_pipe_r[0], ram_read};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_capture_start) write_index_r <= '0;
    else if (i_capture_valid) write_index_r <= write_index_r + RUN_COUNT_W'(1);
  end

  kl_ram #(
      .DEPTH (MAX_RUNS),
      .WORDS (1),
      .WORD_W(ROOT_ENTRY_W)
  ) u_run_ram (
      .i_clk(i_clk),
      .i_en(i_capture_valid || ram_read),
      .i_we(i_capture_valid),
      .i_addr(i_capture_valid ? write_index_r[RUN_COUNT_W-2:0] : read_index_r[RUN_COUNT_W-2:0]),
      .i_wdata(i_capture_run),
      .i_wmask(1'b1),
      .i_poison(1'b0),
      .o_rdata(ram_entry),
      .o_corrected(ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  // A run's range ends at the next run's boundary, so a run is offered once the next one has
  // arrived, or at the end of the list. A later pass starts at i_resume.
  assign run_arrives = read_pipe_r[1];
  assign walk_end = ((read_index_r == runs_r) || failed_r) && (read_pipe_r == '0) &&
      !previous_valid_r && !offer_valid_r && !apply_busy;

  always_comb begin
    offer_load = 1'b0;
    offer_run  = previous_r;
    offer_end  = FULL_RANGE;
    if (run_arrives && previous_valid_r && !ram_uncorrectable) begin
      offer_load = 1'b1;
      offer_end  = ram_entry.boundary - ROOT_BITS'(1);
    end else if ((state_r == DRAIN_WALK) && (read_index_r == runs_r) && (read_pipe_r == '0) &&
                 previous_valid_r && !offer_valid_r) begin
      offer_load = 1'b1;
    end
    if (offer_run.boundary < i_resume) offer_run.boundary = i_resume;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_valid_r <= 1'b0;
      offer_valid_r <= 1'b0;
    end else begin
      if ((state_r == DRAIN_CAPTURE) || ((state_r == DRAIN_DONE) && i_again)) begin
        read_index_r <= '0;
        previous_valid_r <= 1'b0;
      end
      if (walk_read) read_index_r <= read_index_r + RUN_COUNT_W'(1);
      if (run_arrives) begin
        previous_valid_r <= !ram_uncorrectable;
        previous_r <= ram_entry;
      end else if (offer_load) begin
        previous_valid_r <= 1'b0;
      end
      if (run_take) offer_valid_r <= 1'b0;
      if (offer_load && (previous_r.kind == ROOT_OVERRIDE) && (offer_end >= i_resume)) begin
        offer_valid_r <= 1'b1;
        offer_r <= offer_run;
        offer_end_r <= offer_end;
      end
    end
  end

  // read-modify-write of the entries of one run, two entries in flight
  assign run_take = offer_valid_r && !active_r;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_free[s]  = slot_state_r[s] == SLOT_FREE;
      slot_write[s] = slot_state_r[s] == SLOT_WRITE;
    end
    free_index  = slot_free[0] ? SLOT_INDEX_W'(0) : SLOT_INDEX_W'(1);
    write_index = slot_write[0] ? SLOT_INDEX_W'(0) : SLOT_INDEX_W'(1);
  end

  // writes go ahead of reads, so at most two entries are ever held
  assign request_take = request_valid_r && i_drain_ready;
  assign issue_write = !request_valid_r && (slot_write != '0);
  assign issue_read = !request_valid_r && !issue_write && active_r && (slot_free != '0);

  assign response_index = i_drain_rsp.tag[SLOT_INDEX_W-1:0];
  assign response_entry = i_drain_rsp.rdata[DIRECT_ENTRY_W-1:0];
  assign response_error = i_drain_rsp.rerror[0];
  assign response_new = apply_run(response_entry, slot_run_r[response_index]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      request_valid_r <= 1'b0;
      for (int unsigned s = 0; s < SLOTS; s++) slot_state_r[s] <= SLOT_FREE;
    end else begin
      if (run_take) begin
        active_r <= 1'b1;
        run_r <= offer_r;
        next_r <= offer_r.boundary;
        end_r <= offer_end_r;
      end

      if (request_take) begin
        request_valid_r <= 1'b0;
        if (request_r.write) slot_state_r[request_r.tag[SLOT_INDEX_W-1:0]] <= SLOT_FREE;
        else slot_state_r[request_r.tag[SLOT_INDEX_W-1:0]] <= SLOT_SENT;
      end

      if (issue_write) begin
        request_valid_r <= 1'b1;
        request_r <= '0;
        request_r.memory <= SLOT_MEM_DIRECT;
        request_r.write <= 1'b1;
        request_r.addr <= SLOT_ADDR_W'({root_r, slot_entry_r[write_index]});
        request_r.tag <= SLOT_TAG_W'(write_index);
        request_r.wmask <= SLOT_WORDS'(1);
        request_r.poison <= SLOT_WORDS'(slot_poison_r[write_index]);
        request_r.wdata <= SLOT_DATA_W'(slot_data_r[write_index]);
        slot_state_r[write_index] <= SLOT_SENT;
      end else if (issue_read) begin
        request_valid_r <= 1'b1;
        request_r <= '0;
        request_r.memory <= SLOT_MEM_DIRECT;
        request_r.addr <= SLOT_ADDR_W'({root_r, next_r});
        request_r.tag <= SLOT_TAG_W'(free_index);
        slot_state_r[free_index] <= SLOT_READ;
        slot_entry_r[free_index] <= next_r;
        slot_run_r[free_index] <= run_r;
        next_r <= next_r + ROOT_BITS'(1);
        if (next_r == end_r) active_r <= 1'b0;
      end

      // An entry read uncorrectable is written back poisoned, so lookups keep punting on it until
      // it is rebuilt from the records, and it is never turned into a good word from a guess.
      if (i_drain_rsp_valid) begin
        slot_state_r[response_index]  <= SLOT_WRITE;
        slot_data_r[response_index]   <= response_new;
        slot_poison_r[response_index] <= response_error;
      end
    end
  end

  assign apply_busy = active_r || (slot_free != '1) || request_valid_r;

  // Entries holding a leaf or a child are counted per root from the drain's own reads and writes,
  // which are the only writes after reset. An uncorrectable read leaves the count unknown.
  assign old_used   = response_entry.leaf_valid || response_entry.child_valid;
  assign new_used   = response_new.leaf_valid || response_new.child_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      unknown_r <= '0;
    end else if (i_drain_rsp_valid) begin
      if (response_error) unknown_r[root_r] <= 1'b1;
      else if (new_used && !old_used) used_r[root_r] <= used_r[root_r] + USED_W'(1);
      else if (!new_used && old_used) used_r[root_r] <= used_r[root_r] - USED_W'(1);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_DIRECT_ROOTS; r++) begin
      o_root_clean[r] = (used_r[r] == '0) && !unknown_r[r];
    end
  end

  assign o_walk_done = state_r == DRAIN_DONE;
  assign o_walk_failed = failed_r;
  assign o_root = root_r;

  assign o_rebuild_valid = i_drain_rsp_valid && response_error;
  assign o_rebuild_entry = slot_entry_r[response_index];
  assign o_rebuild_run = slot_run_r[response_index];

  assign o_drain_valid = request_valid_r && i_rst_n;
  assign o_drain_req = request_r;

  // errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_corrected <= 1'b0;
      o_ecc_uncorrectable <= 1'b0;
      o_run_ecc_corrected <= 1'b0;
      o_run_ecc_uncorrectable <= 1'b0;
    end else begin
      o_ecc_corrected <= i_drain_rsp_valid && i_drain_rsp.rcorrected[0] && !response_error;
      o_ecc_uncorrectable <= i_drain_rsp_valid && response_error;
      o_run_ecc_corrected <= run_arrives && ram_corrected && !ram_uncorrectable;
      o_run_ecc_uncorrectable <= run_arrives && ram_uncorrectable;
    end
    o_ecc_entry <= slot_entry_r[response_index];
  end

  // assertions
`ifndef SYNTHESIS
  a_request_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
      o_drain_req
  ));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_rsp_valid |-> (slot_state_r[response_index] == SLOT_SENT) &&
      !((request_r.tag[SLOT_INDEX_W-1:0] == response_index) && request_valid_r));

  a_run_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_take |-> (offer_r.kind == ROOT_OVERRIDE) && (offer_r.boundary <= offer_end_r));

  a_capture_in_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_capture_valid |-> (state_r == DRAIN_CAPTURE) && (write_index_r < RUN_COUNT_W'(MAX_RUNS)));

  a_capture_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DRAIN_CAPTURE) && i_capture_end && i_capture_ok |-> (write_index_r == runs_r));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_capture_start |-> (state_r == DRAIN_IDLE) && !apply_busy);

  a_again_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_again |-> (state_r == DRAIN_DONE));

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_rsp_valid && !response_error && !new_used && old_used |-> (used_r[root_r] != '0));
`endif

endmodule
