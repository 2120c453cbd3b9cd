module kl_node_alloc_formal
  import kl_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES = 2,
    parameter  int unsigned UNIT_W      = 2,
    parameter  int unsigned RESERVE_W   = 3,
    parameter  int unsigned FLIGHT_MAX  = 2,
    parameter  int unsigned FLIGHT_W    = 2,
    localparam int unsigned CLASS_W     = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned UNITS       = 1 << UNIT_W,
    localparam int unsigned COUNT_W     = UNIT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookups and flips
    input logic   i_admit,
    input logic   i_release,
    input epoch_t i_release_epoch,
    input logic   i_flip,

    // change side
    input logic                                  i_reserve_valid,
    input logic [NUM_CLASSES-1:0][RESERVE_W-1:0] i_reserve_count,
    input logic                                  i_reserve_check,
    input logic                                  i_return_valid,
    input logic [NUM_CLASSES-1:0][RESERVE_W-1:0] i_return_count,
    input logic [NUM_CLASSES-1:0]                i_alloc,
    input logic                                  i_free_valid,
    input logic [    CLASS_W-1:0]                i_free_class,
    input logic [     UNIT_W-1:0]                i_free_unit,
    input logic                                  i_free_deferred,
    input logic [            7:0]                i_select
);

  localparam int unsigned CAPACITY[NUM_CLASSES] = '{default: UNITS};
  localparam int unsigned RESERVE[NUM_CLASSES] = '{default: 1};

  epoch_t epoch;
  logic [NUM_EPOCHS-1:0] live;
  epoch_t oldest;
  logic drain_valid;
  epoch_t drain_epoch;
  logic reserve_ready;
  logic reserve_granted;
  logic reserve_wait;
  logic reserve_capacity;
  logic [NUM_CLASSES-1:0] unit_valid;
  logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit;
  logic free_ready;
  logic [31:0] free_count;
  logic [31:0] deferred_count;
  logic corrected;
  logic fatal;
  logic [FLIGHT_W-1:0] in_flight[NUM_EPOCHS];
  logic [NUM_CLASSES-1:0][UNITS-1:0] allocated;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] reserved;

  kl_epoch_tracker u_epoch_tracker (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_epoch        (epoch),
      .i_admit        (i_admit),
      .i_release      (i_release),
      .i_release_epoch(i_release_epoch),
      .i_flip         (i_flip),
      .o_live         (live),
      .o_oldest       (oldest),
      .o_drain_valid  (drain_valid),
      .o_drain_epoch  (drain_epoch)
  );

  kl_node_alloc #(
      .NUM_CLASSES(NUM_CLASSES),
      .CAPACITY   (CAPACITY),
      .UNIT_W     (UNIT_W),
      .RESERVE_W  (RESERVE_W),
      .RESERVE    (RESERVE)
  ) u_node_alloc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_epoch           (epoch),
      .i_drain_valid     (drain_valid),
      .i_drain_epoch     (drain_epoch),
      .i_reserve_valid   (i_reserve_valid),
      .o_reserve_ready   (reserve_ready),
      .i_reserve_count   (i_reserve_count),
      .i_reserve_check   (i_reserve_check),
      .o_reserve_granted (reserve_granted),
      .o_reserve_wait    (reserve_wait),
      .o_reserve_capacity(reserve_capacity),
      .i_return_valid    (i_return_valid),
      .i_return_count    (i_return_count),
      .o_unit_valid      (unit_valid),
      .o_unit            (unit),
      .i_alloc           (i_alloc),
      .i_free_valid      (i_free_valid),
      .o_free_ready      (free_ready),
      .i_free_class      (i_free_class),
      .i_free_unit       (i_free_unit),
      .i_free_deferred   (i_free_deferred),
      .i_select          (i_select),
      .o_free_count      (free_count),
      .o_deferred_count  (deferred_count),
      .o_corrected       (corrected),
      .o_fatal           (fatal)
  );

  kl_node_alloc_props #(
      .NUM_CLASSES(NUM_CLASSES),
      .CAPACITY   (CAPACITY),
      .UNIT_W     (UNIT_W),
      .RESERVE_W  (RESERVE_W),
      .FLIGHT_W   (FLIGHT_W)
  ) u_props (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_epoch          (epoch),
      .i_admit          (i_admit),
      .i_release        (i_release),
      .i_release_epoch  (i_release_epoch),
      .i_reserve_valid  (i_reserve_valid),
      .i_reserve_ready  (reserve_ready),
      .i_reserve_count  (i_reserve_count),
      .i_reserve_granted(reserve_granted),
      .i_return_valid   (i_return_valid),
      .i_return_count   (i_return_count),
      .i_unit           (unit),
      .i_alloc          (i_alloc),
      .i_free_valid     (i_free_valid),
      .i_free_ready     (free_ready),
      .i_free_class     (i_free_class),
      .i_free_unit      (i_free_unit),
      .i_free_deferred  (i_free_deferred),
      .i_select         (i_select),
      .i_free_count     (free_count),
      .i_deferred_count (deferred_count),
      .o_in_flight      (in_flight),
      .o_allocated      (allocated),
      .o_reserved       (reserved)
  );

  // environment
  logic first_r = 1'b1;
  logic [NUM_CLASSES-1:0][UNITS-1:0] blocked_once_r = '0;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      blocked_once_r <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned u = 0; u < UNITS; u++) begin
          if (u_props.blocking_r[c][u] != '0) blocked_once_r[c][u] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);

    // lookups in flight stay few, and only a lookup in flight is released
    if (i_admit) assume (in_flight[epoch] < FLIGHT_W'(FLIGHT_MAX));
    if (i_release) assume (in_flight[i_release_epoch] != '0);

    // allocation and return only against reservations held, one free of an allocated unit
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (i_alloc[c]) assume (unit_valid[c]);
      assume (32'(i_alloc[c]) + (i_return_valid ? 32'(i_return_count[c]) : 0) <= 32'(reserved[c]));
    end
    if (i_free_valid)
      assume ((32'(i_free_class) < NUM_CLASSES) && allocated[i_free_class][i_free_unit]);
  end

  // Invariants that make the properties inductive. They look inside the design, which only this
  // top does, and restate the design's own assertions together with the links to the shadow.
  localparam int unsigned TRACKER_COUNT_W = $clog2(CB_DEPTH + 1);

  typedef logic [UNIT_W-1:0] position_t;
  typedef logic [COUNT_W-1:0] count_t;

  epoch_t tracker_current;
  epoch_t tracker_drain;
  epoch_t alloc_epoch;
  epoch_t current_rel;
  epoch_t alloc_rel;

  assign tracker_current = u_epoch_tracker.current_r;
  assign tracker_drain = u_epoch_tracker.drain_epoch_r;
  assign alloc_epoch = u_node_alloc.epoch_r;
  assign current_rel = tracker_current - tracker_drain;
  assign alloc_rel = alloc_epoch - tracker_drain;

  always_comb begin
    if (!first_r) begin
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        assert (u_epoch_tracker.count_r[e] == TRACKER_COUNT_W'(in_flight[e]));
        assert (in_flight[e] <= FLIGHT_W'(FLIGHT_MAX));
        assert ((in_flight[e] == '0) || (epoch_t'(epoch_t'(e) - tracker_drain) <= current_rel));
      end
      if (!u_node_alloc.epoch_seen_r) begin
        assert ((alloc_epoch == '0) && (tracker_current == '0) && (tracker_drain == '0));
      end else begin
        assert ((tracker_current == alloc_epoch) || (tracker_current == epoch_t'(alloc_epoch + 1'b1)));
      end
      assert (alloc_rel <= current_rel);
      assert (u_props.request_pending_r ==
              (u_node_alloc.granted_r || u_node_alloc.wait_r || u_node_alloc.capacity_r));
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_lemma
    localparam int unsigned CHECK_W = secded_check_w(UNIT_W);
    localparam int unsigned CODE_W = UNIT_W + CHECK_W;

    position_t tail;
    position_t head;
    position_t ring_start;
    count_t fetchable;
    count_t deferred;
    count_t open_count;
    count_t closed[NUM_EPOCHS];
    count_t watermark;
    count_t free_units;
    count_t available;
    count_t reserved_units;
    count_t allocated_units;
    count_t buffer_count;
    count_t pending;
    count_t ring_size;
    count_t group_end[NUM_EPOCHS];
    logic [1:0] fetch;
    position_t buffer_unit[4];
    logic [CODE_W-1:0] word[UNITS];
    logic [CHECK_W-1:0] word_check[UNITS];
    position_t ring_position[UNITS];
    logic [UNITS-1:0] ring_live;
    logic [UNITS-1:0] ring_deferred;
    count_t deferred_index[UNITS];
    epoch_t tag_rel[UNITS];
    count_t occurrences[UNITS];
    logic [UNITS-1:0] unit_deferred;

    assign tail = u_node_alloc.g_class[c].u_free_list.tail_r;
    assign head = u_node_alloc.g_class[c].u_free_list.head_r;
    assign fetchable = u_node_alloc.g_class[c].u_free_list.fetchable_r;
    assign deferred = u_node_alloc.g_class[c].u_free_list.deferred_r;
    assign open_count = u_node_alloc.g_class[c].u_free_list.open_r;
    assign closed = u_node_alloc.g_class[c].u_free_list.closed_r;
    assign watermark = u_node_alloc.g_class[c].u_free_list.watermark_r;
    assign free_units = u_node_alloc.g_class[c].u_free_list.free_r;
    assign available = u_node_alloc.g_class[c].u_free_list.available_r;
    assign reserved_units = u_node_alloc.g_class[c].u_free_list.reserved_r;
    assign allocated_units = u_node_alloc.g_class[c].u_free_list.allocated_r;
    assign buffer_count = u_node_alloc.g_class[c].u_free_list.buffer_count_r;
    assign fetch = u_node_alloc.g_class[c].u_free_list.fetch_r;
    assign buffer_unit = u_node_alloc.g_class[c].u_free_list.buffer_unit_r;
    assign word = u_node_alloc.g_class[c].u_free_list.u_ram.mem_r;

    assign pending = count_t'(fetch[0]) + count_t'(fetch[1]);
    assign ring_size = pending + fetchable + deferred;
    assign ring_start = head - position_t'(pending);

    // deferred groups, oldest epoch first
    always_comb begin
      count_t sum;
      sum = '0;
      for (int unsigned j = 0; j < NUM_EPOCHS; j++) begin
        if (epoch_t'(j) < alloc_rel) sum = sum + closed[tracker_drain+epoch_t'(j)];
        else if (epoch_t'(j) == alloc_rel) sum = sum + open_count;
        group_end[j] = sum;
      end
    end

    // ring offsets
    for (genvar k = 0; k < UNITS; k++) begin : g_offset
      kl_secded_enc #(
          .DATA_W(UNIT_W)
      ) u_check (
          .i_data  (word[ring_position[k]][UNIT_W-1:0]),
          .i_poison(1'b0),
          .o_check (word_check[k])
      );

      assign ring_position[k] = ring_start + position_t'(k);
      assign ring_live[k] = count_t'(k) < ring_size;
      assign ring_deferred[k] = ring_live[k] && (count_t'(k) >= (pending + fetchable));
      assign deferred_index[k] = count_t'(k) - pending - fetchable;

      always_comb begin
        tag_rel[k] = epoch_t'(NUM_EPOCHS - 1);
        for (int j = NUM_EPOCHS - 1; j >= 0; j--) begin
          if (deferred_index[k] < group_end[j]) tag_rel[k] = epoch_t'(j);
        end
      end
    end

    // where each unit is
    always_comb begin
      for (int unsigned u = 0; u < UNITS; u++) begin
        occurrences[u]   = count_t'(allocated[c][u]) + count_t'(count_t'(u) >= watermark);
        unit_deferred[u] = 1'b0;
        for (int unsigned i = 0; i < 4; i++) begin
          if ((count_t'(i) < buffer_count) && (buffer_unit[i] == position_t'(u))) begin
            occurrences[u] = occurrences[u] + 1'b1;
          end
        end
        for (int unsigned k = 0; k < UNITS; k++) begin
          if (ring_live[k] && (word[ring_position[k]][UNIT_W-1:0] == position_t'(u))) begin
            occurrences[u] = occurrences[u] + 1'b1;
            if (ring_deferred[k]) unit_deferred[u] = 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (!first_r) begin
        // counts, added without wrapping
        assert ((free_units <= count_t'(UNITS)) && (deferred <= count_t'(UNITS)) &&
                (allocated_units <= count_t'(UNITS)) && (available <= count_t'(UNITS)) &&
                (reserved_units <= count_t'(UNITS)) && (fetchable <= count_t'(UNITS)) &&
                (open_count <= count_t'(UNITS)) && (watermark <= count_t'(UNITS)) &&
                (buffer_count <= count_t'(4)));
        for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
          assert (closed[e] <= count_t'(UNITS));
        end
        assert ((32'(allocated_units) + 32'(free_units) + 32'(deferred)) == UNITS);
        assert ((32'(available) + 32'(reserved_units)) == 32'(free_units));
        assert (32'(free_units) == (UNITS - 32'(watermark) + 32'(fetchable) + 32'(pending)
                                    + 32'(buffer_count)));
        assert (32'(deferred) == (32'(open_count) + 32'(closed[0]) + 32'(closed[1])
                                  + 32'(closed[2]) + 32'(closed[3])));
        assert ((32'(buffer_count) + 32'(pending)) <= 4);
        assert ((32'(pending) + 32'(fetchable) + 32'(deferred)) <= UNITS);
        assert (allocated_units == u_props.allocated_count_r[c]);
        assert (32'(reserved_units) == (32'(u_props.reserved_r[c]) +
                                        ((u_props.request_pending_r && u_node_alloc.granted_r) ?
                                         32'(u_props.request_r[c]) : 0)));

        // ring and read pipeline
        assert (tail == (ring_start + position_t'(ring_size)));
        assert (!fetch[0] || (u_node_alloc.g_class[c].u_free_list.u_ram.read_r &&
                              (u_node_alloc.g_class[c].u_free_list.u_ram.g_array.address_r
                               == position_t'(head - 1'b1))));
        assert (!fetch[1] || (u_node_alloc.g_class[c].u_free_list.u_ram.line_r
                              == word[position_t'(head - 1'b1 - position_t'(fetch[0]))]));
        for (int unsigned k = 0; k < UNITS; k++) begin
          assert (!ring_live[k] || (word[ring_position[k]][CODE_W-1:UNIT_W] == word_check[k]));
        end

        // every unit in exactly one place
        for (int unsigned u = 0; u < UNITS; u++) begin
          assert (occurrences[u] == count_t'(1));
        end

        // deferred groups lie inside the live epoch window
        for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
          assert ((closed[e] == '0) || (epoch_t'(epoch_t'(e) - tracker_drain) < alloc_rel));
        end
        assert (group_end[NUM_EPOCHS-1] == deferred);

        // a unit blocked by lookups is deferred in a group no older than their epochs
        for (int unsigned u = 0; u < UNITS; u++) begin
          assert (unit_deferred[u] || (u_props.blocking_r[c][u] == '0));
        end
        for (int unsigned k = 0; k < UNITS; k++) begin
          for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
            assert (!ring_deferred[k] ||
                    !u_props.blocking_r[c][word[ring_position[k]][UNIT_W-1:0]][e] ||
                    (epoch_t'(epoch_t'(e) - tracker_drain) <= tag_rel[k]));
          end
        end
      end
    end
  end

  // reachability
  logic checked_r;

  always_ff @(posedge i_clk) begin
    checked_r <= i_reserve_valid && reserve_ready && i_reserve_check;
  end

  always_comb begin
    if (i_rst_n) begin
      cover (reserve_wait);
      cover (reserve_capacity);
      cover (reserve_capacity && checked_r);
      cover (i_alloc[0] && blocked_once_r[0][unit[0]]);
    end
  end

endmodule
