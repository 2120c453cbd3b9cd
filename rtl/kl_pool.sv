module kl_pool
  import kl_pkg::*;
  import kl_pool_pkg::*;
#(
    parameter  int unsigned LINES          = 1024,
    parameter  int unsigned LEAF_LINES     = 128,
    parameter  int unsigned KINDS          = 4,
    parameter  int unsigned RESERVE_W      = 6,
    parameter  int unsigned RESERVE        = 0,
    parameter  int unsigned LEAF_RESERVE   = 0,
    parameter  int unsigned DEFERRED_DEPTH = 1024,
    localparam int unsigned UNIT_W         = $clog2(LINES) + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // epochs
    input  logic   i_close,
    input  epoch_t i_close_epoch,
    input  logic   i_drain,
    input  epoch_t i_drain_epoch,
    output logic   o_advance,
    output logic   o_ready,

    // reservations, per kind
    input  logic [KINDS-1:0][RESERVE_W-1:0] i_request,
    input  logic                            i_check,
    output logic                            o_fits,
    output logic                            o_covers,
    input  logic                            i_grant,
    input  logic                            i_return,
    input  logic [KINDS-1:0][RESERVE_W-1:0] i_return_count,

    // allocation
    output logic [KINDS-1:0]             o_unit_valid,
    output logic [KINDS-1:0][UNIT_W-1:0] o_unit,
    input  logic [KINDS-1:0]             i_alloc,

    // frees
    input  logic              i_free,
    output logic              o_free_ready,
    input  logic [       1:0] i_free_kind,
    input  logic [UNIT_W-1:0] i_free_unit,
    input  logic              i_free_deferred,

    // counts and errors
    output logic [KINDS-1:0][31:0] o_free_count,
    output logic [KINDS-1:0][31:0] o_deferred_count,
    output logic                   o_corrected,
    output logic                   o_uncorrectable
);

  localparam int unsigned COUNT_W = $clog2(4 * LINES + 1);
  localparam int unsigned SUM_W = RESERVE_W + 2;
  localparam int unsigned SPARE_W = ((COUNT_W > SUM_W) ? COUNT_W : SUM_W) + 2;
  localparam int unsigned LEAF_KIND = 3;
  localparam bit HAS_LEAF = KINDS > LEAF_KIND;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FIFO_W = (DEFERRED_DEPTH > 1) ? $clog2(DEFERRED_DEPTH) : 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(DEFERRED_DEPTH + 1);
  localparam int unsigned ENTRY_W = KIND_W + UNIT_W;
  localparam logic [FIFO_W-1:0] FIFO_LAST = FIFO_W'(DEFERRED_DEPTH - 1);
  localparam logic [FIFO_COUNT_W-1:0] FIFO_FULL = FIFO_COUNT_W'(DEFERRED_DEPTH);
  localparam logic [FIFO_COUNT_W-1:0] FIFO_HALF = FIFO_COUNT_W'(DEFERRED_DEPTH / 2);
  localparam logic [COUNT_W-1:0] CAPACITY_QUARTERS = COUNT_W'(4 * LINES);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [SPARE_W-1:0] spare_t;
  typedef logic signed [SUM_W+1:0] delta_t;

  function automatic logic [FIFO_W-1:0] step(input logic [FIFO_W-1:0] pointer);
    return (pointer == FIFO_LAST) ? '0 : pointer + 1'b1;
  endfunction

  function automatic count_t quarters_of(kind_e kind);
    return count_t'(kind_quarters(kind));
  endfunction

  function automatic logic is_leaf_line(logic [UNIT_W-3:0] line);
    return int'(line) < int'(LEAF_LINES);
  endfunction

  // budget and buffers
  count_t held_r[KINDS];
  count_t held_nxt[KINDS];
  logic [KINDS-1:0] buffer_valid_r;
  logic [KINDS-1:0] buffer_valid_nxt;
  logic [UNIT_W-1:0] buffer_unit_r[KINDS];
  logic [KINDS-1:0] filling_r;
  logic [KINDS-1:0] filling_nxt;

  // whole free lines, free quarters and halves of the bitmaps, deferred pieces
  count_t whole_plain_r;
  count_t whole_plain_nxt;
  count_t whole_leaf_r;
  count_t whole_leaf_nxt;
  count_t quarters_r;
  count_t quarters_nxt;
  count_t halves_r;
  count_t halves_nxt;
  count_t deferred_quarters_r;
  count_t deferred_quarters_nxt;
  count_t deferred_plain_r;
  count_t deferred_plain_nxt;
  count_t deferred_leaf_r;
  count_t deferred_leaf_nxt;

  // spare lines for the reservation checks: the fit's registered part, and the covers with and
  // without the reserve
  spare_t base_leaf_r;
  spare_t base_all_r;
  delta_t edge_leaf_r;
  delta_t edge_all_r;
  delta_t edge_leaf_nxt;
  delta_t edge_all_nxt;
  spare_t fit_leaf;
  spare_t fit_all;
  spare_t cover_leaf_r;
  spare_t cover_all_r;
  spare_t cover_leaf_checked_r;
  spare_t cover_all_checked_r;
  delta_t cover_leaf_delta;
  delta_t cover_all_delta;

  // free queue, head at entry 0
  kind_e queue_kind_r[QUEUE_DEPTH];
  logic [UNIT_W-1:0] queue_unit_r[QUEUE_DEPTH];
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_nxt;
  logic [QUEUE_COUNT_W-1:0] queue_push_index;

  // deferred fifo, with the entries up to a drained close releasable
  logic [FIFO_W-1:0] tail_r;
  logic [FIFO_W-1:0] head_r;
  logic [FIFO_COUNT_W-1:0] stored_r;
  logic [FIFO_COUNT_W-1:0] stored_nxt;
  logic [FIFO_COUNT_W-1:0] releasable_r;
  logic [FIFO_COUNT_W-1:0] releasable_nxt;
  logic [FIFO_COUNT_W-1:0] open_r;
  logic [FIFO_COUNT_W-1:0] open_nxt;
  logic [FIFO_COUNT_W-1:0] closed_r[NUM_EPOCHS];
  logic [FIFO_COUNT_W-1:0] closed_nxt[NUM_EPOCHS];
  logic [FIFO_COUNT_W-1:0] release_count;
  logic release_open;
  logic [1:0] fetch_r;
  logic release_valid_r;
  logic release_valid_nxt;
  kind_e release_kind_r;
  logic [UNIT_W-1:0] release_unit_r;
  logic read_want;
  logic read_issue;
  logic [ENTRY_W-1:0] fifo_rdata;
  logic fifo_corrected;
  logic fifo_uncorrectable;

  // search unit
  logic search_ready;
  logic search_open;
  logic start;
  logic start_fill;
  kind_e start_kind;
  logic start_release;
  logic [UNIT_W-1:0] start_unit;
  logic done;
  logic done_fill;
  kind_e done_kind;
  logic done_release;
  logic [UNIT_W-1:0] done_unit;
  logic [3:0] done_old_mask;
  logic [3:0] done_new_mask;
  category_e done_old_category;
  category_e done_new_category;
  logic done_leaf;
  logic done_missed;
  logic cancel;
  logic search_corrected;
  logic search_uncorrectable;

  // scheduling
  logic take_free;
  logic take_fill;
  logic take_release;
  logic take_give_back;
  logic [KINDS-1:0] spent;
  logic [KINDS-1:0] fill_want;
  logic [KINDS-1:0] give_back_want;
  kind_e fill_kind;
  kind_e give_back_kind;

  // ports
  logic free_accept;
  logic free_now;
  logic free_later;
  kind_e free_kind;
  logic [SUM_W-1:0] request_sum;
  logic [SUM_W-1:0] request_leaf;
  logic [SUM_W-1:0] return_sum;
  logic request_nonzero;
  logic checked;

  assign free_kind = kind_e'(i_free_kind);
  assign o_ready = search_ready;

  // Frees: the queue takes immediate ones, the fifo deferred ones. The ready does not depend on
  // whether the offered free is deferred, so a source may decide from the state alone.
  assign o_free_ready = search_ready && (queue_count_r != QUEUE_COUNT_W'(QUEUE_DEPTH)) &&
      (stored_r != FIFO_FULL) && !read_want;
  assign free_accept = i_free && o_free_ready;
  assign free_now = free_accept && !i_free_deferred;
  assign free_later = free_accept && i_free_deferred;

  // No budget is left after this edge's allocations and returns, without a grant. An equality
  // with the small sum of the edge keeps the subtraction off the ports' path to the search unit.
  always_comb begin
    for (int unsigned k = 0; k < KINDS; k++) begin
      spent[k] = held_r[k] == (count_t'(i_alloc[k]) +
          (i_return ? count_t'(i_return_count[k]) : '0));
    end
  end

  // Scheduling, frees first, then fills, releases and give-backs. A fill starts and lands only
  // while budget remains after the edge, so a return never leaves an unoffered piece carved.
  always_comb begin
    fill_want = '0;
    give_back_want = '0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      fill_want[k] = !spent[k] && !buffer_valid_r[k] && !filling_r[k];
      give_back_want[k] = buffer_valid_r[k] && (held_r[k] == '0);
    end
    fill_kind = KIND_QUARTER;
    give_back_kind = KIND_QUARTER;
    for (int k = KINDS - 1; k >= 0; k--) begin
      if (fill_want[k]) fill_kind = kind_e'(k);
      if (give_back_want[k]) give_back_kind = kind_e'(k);
    end
  end

  assign take_free = search_open && (queue_count_r != '0);
  assign take_fill = search_open && !take_free && (fill_want != '0);
  assign take_release = search_open && !take_free && !take_fill && release_valid_r;
  assign take_give_back = search_open && !take_free && !take_fill && !take_release &&
      (give_back_want != '0);
  assign start = take_free || take_fill || take_release || take_give_back;
  assign start_fill = take_fill;
  assign start_release = take_release;

  always_comb begin
    start_kind = queue_kind_r[0];
    start_unit = queue_unit_r[0];
    if (take_fill) begin
      start_kind = fill_kind;
      start_unit = '0;
    end else if (take_release) begin
      start_kind = release_kind_r;
      start_unit = release_unit_r;
    end else if (take_give_back) begin
      start_kind = give_back_kind;
      start_unit = buffer_unit_r[give_back_kind];
    end
  end

  kl_pool_search #(
      .LINES     (LINES),
      .LEAF_LINES(LEAF_LINES)
  ) u_search (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_ready            (search_ready),
      .o_open             (search_open),
      .i_start            (start),
      .i_fill             (start_fill),
      .i_kind             (start_kind),
      .i_release          (start_release),
      .i_unit             (start_unit),
      .i_cancel           (cancel),
      .o_done             (done),
      .o_done_fill        (done_fill),
      .o_done_kind        (done_kind),
      .o_done_release     (done_release),
      .o_done_unit        (done_unit),
      .o_done_old_mask    (done_old_mask),
      .o_done_new_mask    (done_new_mask),
      .o_done_old_category(done_old_category),
      .o_done_new_category(done_new_category),
      .o_done_leaf        (done_leaf),
      .o_done_missed      (done_missed),
      .o_corrected        (search_corrected),
      .o_uncorrectable    (search_uncorrectable)
  );

  // free queue
  assign queue_push_index = queue_count_r - QUEUE_COUNT_W'(take_free);
  assign queue_count_nxt  = queue_push_index + QUEUE_COUNT_W'(free_now);

  always_ff @(posedge i_clk) begin
    if (take_free) begin
      for (int unsigned i = 0; i + 1 < QUEUE_DEPTH; i++) begin
        queue_kind_r[i] <= queue_kind_r[i+1];
        queue_unit_r[i] <= queue_unit_r[i+1];
      end
    end
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (free_now && (queue_push_index == QUEUE_COUNT_W'(i))) begin
        queue_kind_r[i] <= free_kind;
        queue_unit_r[i] <= i_free_unit;
      end
    end
  end

  // deferred fifo: a close keeps the count appended since the previous close, and that epoch's
  // drain makes as many entries releasable
  assign release_open = i_drain && i_close && (i_close_epoch == i_drain_epoch);

  always_comb begin
    release_count = '0;
    if (i_drain) release_count = release_open ? open_r : closed_r[i_drain_epoch];
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      closed_nxt[e] = closed_r[e];
    end
    if (i_drain) closed_nxt[i_drain_epoch] = '0;
    if (i_close && !release_open) closed_nxt[i_close_epoch] = open_r;
  end

  assign open_nxt = (i_close ? '0 : open_r) + FIFO_COUNT_W'(free_later);

  // one read at a time into the release register, which deferred frees make way for
  assign read_want = !release_valid_r && (fetch_r == '0) && (releasable_r != '0);
  assign read_issue = read_want && !free_later;
  assign stored_nxt = stored_r + FIFO_COUNT_W'(free_later) - FIFO_COUNT_W'(read_issue);
  assign releasable_nxt = releasable_r + release_count - FIFO_COUNT_W'(read_issue);
  assign release_valid_nxt = fetch_r[1] || (release_valid_r && !take_release);

  kl_ram #(
      .DEPTH (DEFERRED_DEPTH),
      .WORDS (1),
      .WORD_W(ENTRY_W)
  ) u_deferred (
      .i_clk          (i_clk),
      .i_en           (i_rst_n && (free_later || read_issue)),
      .i_we           (free_later),
      .i_addr         (free_later ? tail_r : head_r),
      .i_wdata        ({i_free_kind, i_free_unit}),
      .i_wmask        (1'b1),
      .i_poison       (1'b0),
      .o_rdata        (fifo_rdata),
      .o_corrected    (fifo_corrected),
      .o_uncorrectable(fifo_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    if (fetch_r[1]) begin
      release_kind_r <= kind_e'(fifo_rdata[ENTRY_W-1:UNIT_W]);
      release_unit_r <= fifo_rdata[UNIT_W-1:0];
    end
  end

  // buffers, filled at the edge that carves the piece
  assign cancel = done && done_fill && spent[done_kind];

  always_comb begin
    buffer_valid_nxt = buffer_valid_r;
    filling_nxt = filling_r;
    for (int unsigned k = 0; k < KINDS; k++) begin
      if (i_alloc[k] || (take_give_back && (give_back_kind == kind_e'(k)))) begin
        buffer_valid_nxt[k] = 1'b0;
      end
      if (done && done_fill && (done_kind == kind_e'(k))) begin
        buffer_valid_nxt[k] = !cancel;
        filling_nxt[k] = 1'b0;
      end
      if (take_fill && (fill_kind == kind_e'(k))) filling_nxt[k] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < KINDS; k++) begin
      if (done && done_fill && (done_kind == kind_e'(k))) buffer_unit_r[k] <= done_unit;
    end
  end

  // counts from the line that an operation changed, and the change of the whole free lines and
  // of the deferred whole lines of each category
  delta_t whole_leaf_delta;
  delta_t whole_all_delta;

  always_comb begin
    delta_t deferred_leaf_delta;
    delta_t deferred_all_delta;
    whole_leaf_delta = '0;
    whole_all_delta = '0;
    deferred_leaf_delta = '0;
    deferred_all_delta = '0;
    if (done) begin
      whole_leaf_delta = delta_t'(done_new_category == CATEGORY_L) -
          delta_t'(done_old_category == CATEGORY_L);
      whole_all_delta = whole_leaf_delta + delta_t'(done_new_category == CATEGORY_F) -
          delta_t'(done_old_category == CATEGORY_F);
    end
    if (done && done_release && (done_kind >= KIND_LINE)) begin
      deferred_all_delta = deferred_all_delta - delta_t'(1);
      if (done_leaf) deferred_leaf_delta = deferred_leaf_delta - delta_t'(1);
    end
    if (free_later && (free_kind >= KIND_LINE)) begin
      deferred_all_delta = deferred_all_delta + delta_t'(1);
      if (is_leaf_line(i_free_unit[UNIT_W-1:2])) begin
        deferred_leaf_delta = deferred_leaf_delta + delta_t'(1);
      end
    end
    cover_leaf_delta = whole_leaf_delta + deferred_leaf_delta;
    cover_all_delta  = whole_all_delta + deferred_all_delta;
  end

  always_comb begin
    count_t done_quarters;
    whole_plain_nxt = whole_plain_r;
    whole_leaf_nxt = whole_leaf_r;
    quarters_nxt = quarters_r;
    halves_nxt = halves_r;
    deferred_quarters_nxt = deferred_quarters_r;
    deferred_plain_nxt = deferred_plain_r;
    deferred_leaf_nxt = deferred_leaf_r;
    done_quarters = quarters_of(done_kind);
    if (done) begin
      quarters_nxt = quarters_r + count_t'($countones(done_new_mask)) -
          count_t'($countones(done_old_mask));
      halves_nxt = halves_r + count_t'(partial_half(done_new_category)) -
          count_t'(partial_half(done_old_category));
      whole_plain_nxt = whole_plain_r + count_t'(done_new_category == CATEGORY_F) -
          count_t'(done_old_category == CATEGORY_F);
      whole_leaf_nxt = whole_leaf_r + count_t'(done_new_category == CATEGORY_L) -
          count_t'(done_old_category == CATEGORY_L);
    end
    if (done && done_release) begin
      deferred_quarters_nxt = deferred_quarters_nxt - done_quarters;
      if (done_kind >= KIND_LINE) begin
        if (done_leaf) deferred_leaf_nxt = deferred_leaf_nxt - 1'b1;
        else deferred_plain_nxt = deferred_plain_nxt - 1'b1;
      end
    end
    if (free_later) begin
      deferred_quarters_nxt = deferred_quarters_nxt + quarters_of(free_kind);
      if (free_kind >= KIND_LINE) begin
        if (is_leaf_line(i_free_unit[UNIT_W-1:2])) deferred_leaf_nxt = deferred_leaf_nxt + 1'b1;
        else deferred_plain_nxt = deferred_plain_nxt + 1'b1;
      end
    end
  end

  // Budget per kind and the spare lines of the fit. A kind's budget not yet in its buffer is
  // max(h - b, 0) for a held budget h and b one when a piece is buffered or filling, and none when a
  // return left the buffer over the budget. A fill in flight counts as buffered and is taken off the
  // whole lines until it lands, so the spare count never runs ahead of the bitmaps. The spare lines
  //   W - sum(f) - sum(max(h - b, 0)) = (W - sum(h)) + sum([h != 0] b - f),
  // for W the whole free lines and f the fills in flight, are formed in the cycle of the check from
  // registers only. W - sum(h) is base_r plus edge_r, the change of the previous edge (its line
  // changes, allocations, returns and grant), which base_r takes in a cycle later. So the ports
  // reach only the short sums of edge_r, and the count is exact at every edge. The grant selects
  // between values formed without it, to keep it late.
  count_t held_option[2][KINDS];
  delta_t edge_leaf_option[2];
  delta_t edge_all_option[2];

  always_comb begin
    return_sum = '0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      return_sum = return_sum + SUM_W'(i_return_count[k]);
    end
  end

  always_comb begin
    edge_all_option[0] = whole_all_delta + delta_t'($countones(i_alloc)) +
        (i_return ? delta_t'(return_sum) : '0);
    edge_leaf_option[0] = whole_leaf_delta;
    if (HAS_LEAF) begin
      edge_leaf_option[0] = edge_leaf_option[0] + delta_t'(i_alloc[KINDS-1]) +
          (i_return ? delta_t'(i_return_count[KINDS-1]) : '0);
    end
    edge_leaf_option[1] = edge_leaf_option[0] - delta_t'(request_leaf);
    edge_all_option[1]  = edge_all_option[0] - delta_t'(request_sum);
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned k = 0; k < KINDS; k++) begin
        count_t budget;
        budget = held_r[k] - count_t'(i_alloc[k]);
        if (g == 1) budget = budget + count_t'(i_request[k]);
        if (i_return) budget = budget - count_t'(i_return_count[k]);
        held_option[g][k] = budget;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < KINDS; k++) begin
      held_nxt[k] = i_grant ? held_option[1][k] : held_option[0][k];
    end
    edge_leaf_nxt = i_grant ? edge_leaf_option[1] : edge_leaf_option[0];
    edge_all_nxt  = i_grant ? edge_all_option[1] : edge_all_option[0];
  end

  // the part of the spare lines from the buffers, between -KINDS and KINDS
  always_comb begin
    delta_t buffered_leaf;
    delta_t buffered_all;
    buffered_leaf = '0;
    buffered_all  = '0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      delta_t term;
      term = delta_t'((held_r[k] != '0) && (buffer_valid_r[k] || filling_r[k])) -
          delta_t'(filling_r[k]);
      buffered_all = buffered_all + term;
      if (HAS_LEAF && (k == KINDS - 1)) buffered_leaf = term;
    end
    fit_leaf = base_leaf_r + spare_t'(edge_leaf_r) + spare_t'(buffered_leaf);
    fit_all  = base_all_r + spare_t'(edge_all_r) + spare_t'(buffered_all);
  end

  // reservation checks
  always_comb begin
    request_sum = '0;
    request_nonzero = 1'b0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      request_sum = request_sum + SUM_W'(i_request[k]);
      request_nonzero = request_nonzero || (i_request[k] != '0);
    end
    request_leaf = HAS_LEAF ? SUM_W'(i_request[KINDS-1]) : '0;
  end

  assign checked = i_check && request_nonzero;
  // the reserve counts in the capacity decision only
  assign o_fits = search_ready &&
      ((spare_t'(request_leaf) <= fit_leaf) && (spare_t'(request_sum) <= fit_all));
  assign o_covers = search_ready && (checked ?
      ((spare_t'(request_leaf) <= cover_leaf_checked_r) &&
       (spare_t'(request_sum) <= cover_all_checked_r)) :
      ((spare_t'(request_leaf) <= cover_leaf_r) && (spare_t'(request_sum) <= cover_all_r)));

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned k = 0; k < KINDS; k++) begin
        held_r[k] <= '0;
      end
      buffer_valid_r <= '0;
      filling_r <= '0;
      whole_plain_r <= count_t'(LINES - LEAF_LINES);
      whole_leaf_r <= count_t'(LEAF_LINES);
      quarters_r <= CAPACITY_QUARTERS;
      halves_r <= '0;
      deferred_quarters_r <= '0;
      deferred_plain_r <= '0;
      deferred_leaf_r <= '0;
      base_leaf_r <= spare_t'(LEAF_LINES);
      base_all_r <= spare_t'(LINES);
      edge_leaf_r <= '0;
      edge_all_r <= '0;
      cover_leaf_r <= spare_t'(LEAF_LINES);
      cover_all_r <= spare_t'(LINES);
      cover_leaf_checked_r <= spare_t'(LEAF_LINES) - spare_t'(LEAF_RESERVE);
      cover_all_checked_r <= spare_t'(LINES) - spare_t'(RESERVE);
      queue_count_r <= '0;
      tail_r <= '0;
      head_r <= '0;
      stored_r <= '0;
      releasable_r <= '0;
      open_r <= '0;
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        closed_r[e] <= '0;
      end
      fetch_r <= '0;
      release_valid_r <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < KINDS; k++) begin
        held_r[k] <= held_nxt[k];
      end
      buffer_valid_r <= buffer_valid_nxt;
      filling_r <= filling_nxt;
      whole_plain_r <= whole_plain_nxt;
      whole_leaf_r <= whole_leaf_nxt;
      quarters_r <= quarters_nxt;
      halves_r <= halves_nxt;
      deferred_quarters_r <= deferred_quarters_nxt;
      deferred_plain_r <= deferred_plain_nxt;
      deferred_leaf_r <= deferred_leaf_nxt;
      base_leaf_r <= base_leaf_r + spare_t'(edge_leaf_r);
      base_all_r <= base_all_r + spare_t'(edge_all_r);
      edge_leaf_r <= edge_leaf_nxt;
      edge_all_r <= edge_all_nxt;
      cover_leaf_r <= cover_leaf_r + spare_t'(cover_leaf_delta);
      cover_all_r <= cover_all_r + spare_t'(cover_all_delta);
      cover_leaf_checked_r <= cover_leaf_checked_r + spare_t'(cover_leaf_delta);
      cover_all_checked_r <= cover_all_checked_r + spare_t'(cover_all_delta);
      queue_count_r <= queue_count_nxt;
      tail_r <= free_later ? step(tail_r) : tail_r;
      head_r <= read_issue ? step(head_r) : head_r;
      stored_r <= stored_nxt;
      releasable_r <= releasable_nxt;
      open_r <= open_nxt;
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        closed_r[e] <= closed_nxt[e];
      end
      fetch_r <= {fetch_r[0], read_issue};
      release_valid_r <= release_valid_nxt;
    end
  end

  // outputs
  assign o_advance = stored_r > FIFO_HALF;

  always_comb begin
    for (int unsigned k = 0; k < KINDS; k++) begin
      o_unit_valid[k] = search_ready && buffer_valid_r[k] && (held_r[k] != '0);
      o_unit[k] = buffer_unit_r[k];
      o_deferred_count[k] = '0;
    end
    o_free_count[0] = 32'(quarters_r);
    o_deferred_count[0] = 32'(deferred_quarters_r);
    if (KINDS > 1) o_free_count[1] = 32'(halves_r);
    if (KINDS > 2) o_free_count[2] = 32'(whole_plain_r);
    if (HAS_LEAF) o_free_count[KINDS-1] = 32'(whole_leaf_r);
  end

  assign o_corrected = search_corrected || (fetch_r[1] && fifo_corrected);
  assign o_uncorrectable = search_uncorrectable || (fetch_r[1] && fifo_uncorrectable);

  // configuration checks
  if ((KINDS < 3) || (KINDS > 4)) begin : g_bad_kinds
    $error("a pool has three or four kinds");
  end
  if ((KINDS == 3) && (LEAF_LINES != 0)) begin : g_bad_root
    $error("a pool without the leaf-backed kind has no leaf-backed lines");
  end
  if ((DEFERRED_DEPTH < 2) || ((DEFERRED_DEPTH & (DEFERRED_DEPTH - 1)) != 0)) begin : g_bad_depth
    $error("the deferred fifo depth must be a power of two");
  end

  // assertions
`ifndef SYNTHESIS
  localparam int unsigned WIDE_W = COUNT_W + 2;

  logic fault_r;
  logic [COUNT_W-1:0] allocated_r;
  logic [COUNT_W-1:0] allocated_nxt;
  logic [COUNT_W-1:0] transit_r;
  logic [COUNT_W-1:0] transit_nxt;
  logic [COUNT_W-1:0] buffered;
  logic [COUNT_W-1:0] queued;
  logic [COUNT_W-1:0] give_back_quarters;
  logic [FIFO_COUNT_W-1:0] closed_sum;
  logic [WIDE_W-1:0] budget_floor[KINDS];

  always_comb begin
    allocated_nxt = allocated_r;
    for (int unsigned k = 0; k < KINDS; k++) begin
      if (i_alloc[k]) allocated_nxt = allocated_nxt + quarters_of(kind_e'(k));
    end
    if (free_accept) allocated_nxt = allocated_nxt - quarters_of(free_kind);
    buffered = '0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      if (buffer_valid_r[k]) buffered = buffered + quarters_of(kind_e'(k));
    end
    queued = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (QUEUE_COUNT_W'(i) < queue_count_r) queued = queued + quarters_of(queue_kind_r[i]);
    end
    give_back_quarters = take_give_back ? quarters_of(give_back_kind) : '0;
    transit_nxt = transit_r + (take_free ? quarters_of(queue_kind_r[0]) : '0) + give_back_quarters;
    if (done && !done_fill && !done_release) transit_nxt = transit_nxt - quarters_of(done_kind);
    closed_sum = '0;
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      closed_sum = closed_sum + closed_r[e];
    end
    for (int unsigned k = 0; k < KINDS; k++) begin
      budget_floor[k] = WIDE_W'(held_r[k]) + (i_grant ? WIDE_W'(i_request[k]) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= 1'b0;
      allocated_r <= '0;
      transit_r <= '0;
    end else begin
      fault_r <= fault_r || o_uncorrectable;
      allocated_r <= allocated_nxt;
      transit_r <= transit_nxt;
    end
  end

  // queued and in-flight frees and give-backs are in transit between their owner and the bitmaps
  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_r)
    (WIDE_W'(allocated_r) + WIDE_W'(quarters_r) + WIDE_W'(deferred_quarters_r) +
     WIDE_W'(buffered) + WIDE_W'(queued) + WIDE_W'(transit_r)) == WIDE_W'(CAPACITY_QUARTERS));

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc & ~o_unit_valid) == '0);

  a_free_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_accept |-> (allocated_r >= quarters_of(
      free_kind
  )));

  a_free_bits_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_r)
    done && !done_fill |-> !done_missed);

  a_fill_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_r)
    done && done_fill |-> !done_missed);

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_later |-> (stored_r != FIFO_FULL));

  a_fifo_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (WIDE_W'(open_r) + WIDE_W'(closed_sum) + WIDE_W'(releasable_r)) == WIDE_W'(stored_r));

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_count_r <= QUEUE_COUNT_W'(QUEUE_DEPTH));

  a_close_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close |-> (closed_r[i_close_epoch] == '0));

  a_grant_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_fits);

  // the spare counts kept by their changes equal the counts formed from the state
  spare_t state_fit_leaf;
  spare_t state_fit_all;

  always_comb begin
    state_fit_leaf = spare_t'(whole_leaf_r);
    state_fit_all  = spare_t'(whole_plain_r) + spare_t'(whole_leaf_r);
    for (int unsigned k = 0; k < KINDS; k++) begin
      spare_t open;
      open = '0;
      if (held_r[k] > count_t'(buffer_valid_r[k] || filling_r[k])) begin
        open = spare_t'(held_r[k]) - spare_t'(buffer_valid_r[k] || filling_r[k]);
      end
      state_fit_all = state_fit_all - open - spare_t'(filling_r[k]);
      if (HAS_LEAF && (k == KINDS - 1)) begin
        state_fit_leaf = state_fit_leaf - open - spare_t'(filling_r[k]);
      end
    end
  end

  a_fit_from_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fit_leaf == state_fit_leaf) && (fit_all == state_fit_all));

  a_cover_from_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cover_leaf_r == (spare_t'(whole_leaf_r) + spare_t'(deferred_leaf_r))) &&
    (cover_all_r == (spare_t'(whole_plain_r) + spare_t'(whole_leaf_r) +
                     spare_t'(deferred_plain_r) + spare_t'(deferred_leaf_r))) &&
    (cover_leaf_checked_r == (cover_leaf_r - spare_t'(LEAF_RESERVE))) &&
    (cover_all_checked_r == (cover_all_r - spare_t'(RESERVE))));

  a_spare_never_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_r)
    (fit_leaf >= 0) && (fit_all >= 0));

  for (genvar k = 0; k < KINDS; k++) begin : g_budget
    a_budget_never_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      budget_floor[k] >= (WIDE_W'(i_alloc[k]) + (i_return ? WIDE_W'(i_return_count[k]) : '0)));
  end

  a_free_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> (32'(i_free_kind) < KINDS));

  a_free_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free |-> ((i_free_kind == 2'd0) || ((i_free_kind == 2'd1) && !i_free_unit[0]) ||
                (i_free_unit[1:0] == 2'd0)));

  a_ready_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |=> o_ready);
`endif

endmodule
