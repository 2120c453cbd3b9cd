package kl_root_pkg;
  import kl_pkg::*;

  // run lists
  localparam int unsigned MAX_RUNS = ROOT_MAX_RUNS;
  localparam int unsigned RUN_COUNT_W = $clog2(MAX_RUNS + 1);
  localparam int unsigned RUN_LINE_COUNT_W = $clog2(ROOT_FENCE_ENTRIES + 1);
  localparam int unsigned WORD_INDEX_W = $clog2(ENTRIES_PER_LINE);
  localparam int unsigned LINE_INDEX_W = $clog2(ROOT_FENCE_ENTRIES);
  localparam int unsigned FAMILIES = 2;

  // units a job retires: a fence line and its run lines
  localparam int unsigned RETIRE_UNITS = ROOT_FENCE_ENTRIES + 1;
  localparam int unsigned RETIRE_W = $clog2(RETIRE_UNITS + 1);

  // publications whose flips are still in the write-slot scheduler
  localparam int unsigned WAITERS = 2;
  localparam int unsigned WAITER_W = $clog2(WAITERS);

  // edits of one table folded into one rebuild and one flip
  localparam int unsigned FOLD = 4;
  localparam int unsigned FOLD_W = $clog2(FOLD);

  // A run of an overlay whose drain is in progress carries this reserved bit once an edit has
  // touched it, so the drain's publication keeps it and passes the untouched runs.
  localparam int unsigned DRAIN_MARK = 0;

  typedef enum logic [4:0] {
    STATE_IDLE,
    STATE_COPY_READ,
    STATE_COPY_WAIT,
    STATE_DECIDE,
    STATE_OPEN,
    STATE_LOAD,
    STATE_EDIT,
    STATE_RESERVE,
    STATE_RESERVE_WAIT,
    STATE_ALLOC,
    STATE_EMIT,
    STATE_CLOSE,
    STATE_COPY_WRITE,
    STATE_DESCRIPTOR,
    STATE_FLIP,
    STATE_REWRITE,
    STATE_REPORT,
    STATE_RETIRE,
    STATE_REBUILD
  } publisher_state_e;

  typedef enum logic [2:0] {
    JOB_EDIT,
    JOB_CONFIGURE,
    JOB_BEGIN,
    JOB_COMMIT,
    JOB_CAPTURE,
    JOB_DRAIN
  } job_e;


  // an overriding run applied to one entry, the rule of the root combine
  // verilator lint_off UNUSEDSIGNAL
  function automatic direct_entry_t apply_run(direct_entry_t entry, root_entry_t run);
    // verilator lint_on UNUSEDSIGNAL
    direct_entry_t result;
    result = entry;
    if (!(entry.leaf_valid && (entry.leaf_length > run.scope_length))) begin
      result.leaf_valid  = run.leaf_valid;
      result.leaf_result = run.leaf_valid ? run.leaf_result : '0;
      result.leaf_length = run.leaf_valid ? run.leaf_length : '0;
    end
    case (run.child_mode)
      CHILD_REPLACE: begin
        result.child_valid = 1'b1;
        result.child = run.child;
      end
      CHILD_CLEAR: begin
        result.child_valid = 1'b0;
        result.child = '0;
      end
      default: begin
      end
    endcase
    result.reserved = '0;
    return result;
  endfunction

endpackage
