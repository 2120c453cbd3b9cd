module kl_free_list
  import kl_pkg::*;
#(
    parameter  int unsigned CAPACITY  = 4,
    parameter  int unsigned COUNT_W   = 3,
    parameter  int unsigned RESERVE_W = 6,
    parameter  int unsigned RESERVE   = 0,
    localparam int unsigned POINTER_W = (CAPACITY > 1) ? $clog2(CAPACITY) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // epochs
    input logic   i_close,
    input epoch_t i_close_epoch,
    input logic   i_drain,
    input epoch_t i_drain_epoch,

    // reservations
    input  logic [RESERVE_W-1:0] i_request,
    input  logic                 i_check,
    output logic                 o_fits,
    output logic                 o_covers,
    input  logic                 i_grant,
    input  logic                 i_return,
    input  logic [RESERVE_W-1:0] i_return_count,

    // allocation
    output logic                 o_unit_valid,
    output logic [POINTER_W-1:0] o_unit,
    input  logic                 i_alloc,

    // frees
    input  logic                 i_free,
    input  logic                 i_free_deferred,
    input  logic [POINTER_W-1:0] i_free_unit,
    output logic                 o_hungry,

    // counts and errors
    output logic [COUNT_W-1:0] o_free,
    output logic [COUNT_W-1:0] o_deferred,
    output logic               o_corrected,
    output logic               o_uncorrectable
);

  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam int unsigned COMPARE_W = (COUNT_W > RESERVE_W) ? COUNT_W : RESERVE_W;
  localparam logic [COUNT_W-1:0] CAPACITY_COUNT = COUNT_W'(CAPACITY);
  localparam logic [POINTER_W-1:0] LAST_POINTER = POINTER_W'(CAPACITY - 1);
  localparam int unsigned WIDE_W = COMPARE_W + 1;

  function automatic logic [POINTER_W-1:0] step(input logic [POINTER_W-1:0] pointer);
    return (pointer == LAST_POINTER) ? '0 : pointer + 1'b1;
  endfunction

  // list pointers and counts, with the safe pointer at head_r plus fetchable_r
  logic [POINTER_W-1:0] tail_r;
  logic [POINTER_W-1:0] tail_nxt;
  logic [POINTER_W-1:0] head_r;
  logic [POINTER_W-1:0] head_nxt;
  logic [COUNT_W-1:0] fetchable_r;
  logic [COUNT_W-1:0] fetchable_nxt;
  logic [COUNT_W-1:0] deferred_r;
  logic [COUNT_W-1:0] deferred_nxt;
  logic [COUNT_W-1:0] open_r;
  logic [COUNT_W-1:0] open_nxt;
  logic [COUNT_W-1:0] closed_r[NUM_EPOCHS];
  logic [COUNT_W-1:0] closed_nxt[NUM_EPOCHS];
  logic [COUNT_W-1:0] watermark_r;
  logic [COUNT_W-1:0] watermark_nxt;

  // unit accounting, free_r equal to available_r plus reserved_r
  logic [COUNT_W-1:0] free_r;
  logic [COUNT_W-1:0] free_nxt;
  logic [COUNT_W-1:0] available_r;
  logic [COUNT_W-1:0] available_nxt;
  logic [COUNT_W-1:0] reserved_r;
  logic [COUNT_W-1:0] reserved_nxt;
  logic [COUNT_W-1:0] allocated_r;
  logic [COUNT_W-1:0] allocated_nxt;

  // prefetch buffer
  logic [POINTER_W-1:0] buffer_unit_r[FETCH_DEPTH];
  logic [POINTER_W-1:0] buffer_unit_nxt[FETCH_DEPTH];
  logic buffer_error_r[FETCH_DEPTH];
  logic buffer_error_nxt[FETCH_DEPTH];
  logic [FETCH_COUNT_W-1:0] buffer_count_r;
  logic [FETCH_COUNT_W-1:0] buffer_count_nxt;
  logic [FETCH_COUNT_W-1:0] buffer_push_index;
  logic [1:0] fetch_r;
  logic [1:0] fetch_nxt;
  logic [FETCH_COUNT_W-1:0] fetch_pending;
  logic hungry_r;
  logic hungry_nxt;

  logic from_buffer;
  logic never_used_left;
  logic buffer_pop;
  logic watermark_take;
  logic free_at_once;
  logic free_held;
  logic release_open;
  logic [COUNT_W-1:0] release_count;
  logic [COUNT_W-1:0] request_count;
  logic [COUNT_W-1:0] return_count;
  logic [COUNT_W-1:0] unallocated;
  logic [COMPARE_W-1:0] available_wide;
  logic [COMPARE_W-1:0] unallocated_wide;
  logic [COMPARE_W-1:0] request_wide;
  logic [COMPARE_W-1:0] return_wide;
  logic read_want;
  logic read_issue;
  logic capture;
  logic [POINTER_W-1:0] ram_unit;
  logic ram_corrected;
  logic ram_uncorrectable;

  // allocation port
  assign from_buffer = buffer_count_r != '0;
  assign never_used_left = watermark_r != CAPACITY_COUNT;
  assign o_unit_valid = from_buffer ? !buffer_error_r[0] : never_used_left;
  assign o_unit = from_buffer ? buffer_unit_r[0] : watermark_r[POINTER_W-1:0];
  assign buffer_pop = i_alloc && from_buffer;
  assign watermark_take = i_alloc && !from_buffer;
  assign watermark_nxt = watermark_r + COUNT_W'(watermark_take);

  // An immediate free joins the allocatable part only when nothing deferred sits ahead of it in the
  // list. Otherwise it is held with the deferred units of the open epoch, so the list stays one FIFO.
  assign free_at_once = i_free && !i_free_deferred && (deferred_r == '0);
  assign free_held = i_free && !free_at_once;

  // A close keeps the number of units appended since the previous close instead of the tail
  // pointer. Adding it to the safe pointer at that epoch's drain lands on the tail the close saw.
  assign release_open = i_drain && i_close && (i_close_epoch == i_drain_epoch);

  always_comb begin
    release_count = '0;
    if (i_drain) begin
      release_count = release_open ? open_r : closed_r[i_drain_epoch];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      closed_nxt[e] = closed_r[e];
    end
    if (i_drain) begin
      closed_nxt[i_drain_epoch] = '0;
    end
    if (i_close && !release_open) begin
      closed_nxt[i_close_epoch] = open_r;
    end
  end

  assign open_nxt = (i_close ? '0 : open_r) + COUNT_W'(free_held);
  assign deferred_nxt = deferred_r + COUNT_W'(free_held) - release_count;

  // list ram port, frees first
  assign fetch_pending = FETCH_COUNT_W'(fetch_r[0]) + FETCH_COUNT_W'(fetch_r[1]);
  assign read_want = (fetchable_r != '0) &&
      ((buffer_count_r + fetch_pending) < FETCH_COUNT_W'(FETCH_DEPTH));
  assign read_issue = read_want && !i_free;

  kl_ram #(
      .DEPTH (CAPACITY),
      .WORDS (1),
      .WORD_W(POINTER_W)
  ) u_ram (
      .i_clk          (i_clk),
      .i_en           (i_rst_n && (i_free || read_issue)),
      .i_we           (i_free),
      .i_addr         (i_free ? tail_r : head_r),
      .i_wdata        (i_free_unit),
      .i_wmask        (1'b1),
      .i_poison       (1'b0),
      .o_rdata        (ram_unit),
      .o_corrected    (ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  assign tail_nxt = i_free ? step(tail_r) : tail_r;
  assign head_nxt = read_issue ? step(head_r) : head_r;
  assign fetchable_nxt = fetchable_r + release_count + COUNT_W'(free_at_once)
      - COUNT_W'(read_issue);

  // read data arrives two edges after the read is sampled
  assign fetch_nxt = {fetch_r[0], read_issue};
  assign capture = fetch_r[1];

  assign buffer_push_index = buffer_count_r - FETCH_COUNT_W'(buffer_pop);
  assign buffer_count_nxt = buffer_push_index + FETCH_COUNT_W'(capture);

  always_comb begin
    for (int unsigned i = 0; i < FETCH_DEPTH; i++) begin
      buffer_unit_nxt[i]  = buffer_unit_r[i];
      buffer_error_nxt[i] = buffer_error_r[i];
    end
    if (buffer_pop) begin
      for (int unsigned i = 0; i + 1 < FETCH_DEPTH; i++) begin
        buffer_unit_nxt[i]  = buffer_unit_r[i+1];
        buffer_error_nxt[i] = buffer_error_r[i+1];
      end
    end
    for (int unsigned i = 0; i < FETCH_DEPTH; i++) begin
      if (capture && (buffer_push_index == FETCH_COUNT_W'(i))) begin
        buffer_unit_nxt[i]  = ram_unit;
        buffer_error_nxt[i] = ram_uncorrectable;
      end
    end
  end

  assign hungry_nxt  = (buffer_count_nxt == '0) && (fetch_nxt == '0) && (fetchable_nxt != '0);

  // reservations
  assign unallocated = CAPACITY_COUNT - allocated_r;

  always_comb begin
    available_wide = '0;
    available_wide[COUNT_W-1:0] = available_r;
    unallocated_wide = '0;
    unallocated_wide[COUNT_W-1:0] = unallocated;
    request_wide = '0;
    request_wide[RESERVE_W-1:0] = i_request;
    return_wide = '0;
    return_wide[RESERVE_W-1:0] = i_return_count;
  end

  // A checked request is covered only with the reserve left over for unchecked ones, and that
  // decides capacity. The reserve does not enter the fit, so budgets granted to checked requests
  // can hold units of the reserve until they give them back. It comes off the counts, not onto
  // the request, to keep the adder off the request's path.
  logic checked;
  logic unallocated_above;
  logic [COMPARE_W-1:0] unallocated_spare;

  assign checked = i_check && (request_wide != '0);
  if (RESERVE == 0) begin : g_no_reserve
    assign unallocated_above = 1'b1;
  end else begin : g_reserve
    assign unallocated_above = unallocated_wide >= COMPARE_W'(RESERVE);
  end
  assign unallocated_spare = unallocated_wide - COMPARE_W'(RESERVE);
  assign o_fits = available_wide >= request_wide;
  assign o_covers = checked ? (unallocated_above && (unallocated_spare >= request_wide)) :
      (unallocated_wide >= request_wide);

  // A granted request is at most available_r and a return at most reserved_r, so both fit COUNT_W.
  // The grant selects between counts formed without it, to keep it late.
  logic [COUNT_W-1:0] available_kept;
  logic [COUNT_W-1:0] reserved_kept;

  assign request_count = i_grant ? request_wide[COUNT_W-1:0] : '0;
  assign return_count = i_return ? return_wide[COUNT_W-1:0] : '0;

  assign available_kept = available_r + return_count + release_count + COUNT_W'(free_at_once);
  assign reserved_kept = reserved_r - return_count - COUNT_W'(i_alloc);
  assign available_nxt = i_grant ? available_kept - request_wide[COUNT_W-1:0] : available_kept;
  assign reserved_nxt = i_grant ? reserved_kept + request_wide[COUNT_W-1:0] : reserved_kept;
  assign free_nxt = free_r + release_count + COUNT_W'(free_at_once) - COUNT_W'(i_alloc);
  assign allocated_nxt = allocated_r + COUNT_W'(i_alloc) - COUNT_W'(i_free);

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      head_r <= '0;
      fetchable_r <= '0;
      deferred_r <= '0;
      open_r <= '0;
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        closed_r[e] <= '0;
      end
      watermark_r <= '0;
      free_r <= CAPACITY_COUNT;
      available_r <= CAPACITY_COUNT;
      reserved_r <= '0;
      allocated_r <= '0;
      buffer_count_r <= '0;
      fetch_r <= '0;
      hungry_r <= 1'b0;
    end else begin
      tail_r <= tail_nxt;
      head_r <= head_nxt;
      fetchable_r <= fetchable_nxt;
      deferred_r <= deferred_nxt;
      open_r <= open_nxt;
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        closed_r[e] <= closed_nxt[e];
      end
      watermark_r <= watermark_nxt;
      free_r <= free_nxt;
      available_r <= available_nxt;
      reserved_r <= reserved_nxt;
      allocated_r <= allocated_nxt;
      buffer_count_r <= buffer_count_nxt;
      fetch_r <= fetch_nxt;
      hungry_r <= hungry_nxt;
    end
  end

  // buffer contents are qualified by buffer_count_r
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < FETCH_DEPTH; i++) begin
      buffer_unit_r[i]  <= buffer_unit_nxt[i];
      buffer_error_r[i] <= buffer_error_nxt[i];
    end
  end

  assign o_hungry = hungry_r;
  assign o_free = free_r;
  assign o_deferred = deferred_r;
  assign o_corrected = capture && ram_corrected;
  assign o_uncorrectable = capture && ram_uncorrectable;

  // assertions
`ifndef SYNTHESIS
  logic [  COUNT_W-1:0] fetch_units;
  logic [  COUNT_W-1:0] free_units;
  logic [COMPARE_W-1:0] reserved_wide;
  logic [  COUNT_W-1:0] closed_sum;
  logic [  COUNT_W-1:0] ring_used;
  logic [  COUNT_W-1:0] ring_expected;

  always_comb begin
    fetch_units = '0;
    fetch_units[FETCH_COUNT_W-1:0] = buffer_count_r + fetch_pending;
  end

  assign free_units = (CAPACITY_COUNT - watermark_r) + fetchable_r + fetch_units;

  always_comb begin
    reserved_wide = '0;
    reserved_wide[COUNT_W-1:0] = reserved_r + request_count - COUNT_W'(i_alloc);
  end

  always_comb begin
    closed_sum = '0;
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      closed_sum = closed_sum + closed_r[e];
    end
  end

  assign ring_used = (tail_r >= head_r) ? COUNT_W'(tail_r - head_r) :
      COUNT_W'(tail_r) + CAPACITY_COUNT - COUNT_W'(head_r);
  assign ring_expected = ((fetchable_r + deferred_r) == CAPACITY_COUNT) ? '0 :
      fetchable_r + deferred_r;

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (allocated_r + free_r + deferred_r) == CAPACITY_COUNT);

  a_free_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == free_units);

  a_free_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (available_r + reserved_r) == free_r);

  a_deferred_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_r + closed_sum) == deferred_r);

  a_ring_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_used == ring_expected);

  a_watermark_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watermark_r <= CAPACITY_COUNT);

  a_fetch_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buffer_count_r + fetch_pending) <= FETCH_COUNT_W'(FETCH_DEPTH));

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> (o_unit_valid && (reserved_r != '0)));

  a_free_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free |-> ((allocated_r != '0) && (32'(i_free_unit) < CAPACITY)));

  a_free_not_hungry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> !hungry_r);

  a_check_leaves_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant && i_check && (request_wide != '0) |->
    (WIDE_W'(unallocated_wide) >= (WIDE_W'(request_wide) + WIDE_W'(RESERVE))));

  a_grant_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_fits);

  a_return_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_return |-> (return_wide <= reserved_wide));

  a_close_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close |-> (closed_r[i_close_epoch] == '0));

  a_hungry_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hungry_r |-> read_issue);
`endif

endmodule
