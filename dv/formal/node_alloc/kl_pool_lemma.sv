module kl_pool_lemma
  import kl_pool_pkg::*;
#(
    parameter  int unsigned LINES       = 8,
    parameter  int unsigned KINDS       = 4,
    localparam int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned COUNT_W     = $clog2(4 * LINES + 1)
) (
    input logic i_check,

    // pool state
    input logic  [  COUNT_W-1:0] i_quarters,
    input logic  [  COUNT_W-1:0] i_deferred_quarters,
    input logic  [    KINDS-1:0] i_buffer_valid,
    input logic  [          2:0] i_queue_count,
    input kind_e                 i_queue_kind         [QUEUE_DEPTH],
    input logic  [          4:0] i_stage,
    input logic                  i_fill,
    input logic                  i_release,
    input kind_e                 i_kind,
    input logic                  i_done,
    input logic                  i_done_fill,
    input logic                  i_done_release,
    input kind_e                 i_done_kind,

    // shadow
    input logic [31:0] i_taken
);

  logic [31:0] buffered;
  logic [31:0] queued;
  logic [31:0] transit;

  // A free or give-back leaves its owner when the search takes it and sets its bits when the
  // search is done. A fill or release moves its quarters at the done edge alone.
  always_comb begin
    buffered = '0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      if (i_buffer_valid[k]) buffered = buffered + 32'(kind_quarters(kind_e'(k)));
    end
    queued = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (3'(i) < i_queue_count) queued = queued + 32'(kind_quarters(i_queue_kind[i]));
    end
    transit = '0;
    if ((i_stage != '0) && !i_fill && !i_release) transit = 32'(kind_quarters(i_kind));
    if (i_done && !i_done_fill && !i_done_release) begin
      transit = transit + 32'(kind_quarters(i_done_kind));
    end
  end

  always_comb begin
    if (i_check) begin
      assert ((i_taken + 32'(i_quarters) + 32'(i_deferred_quarters) + buffered + queued + transit)
              == 4 * LINES);
    end
  end

endmodule
