module kl_node_alloc_m55_miter
  import kl_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES              = 2,
    parameter  int unsigned UNIT_W                   = 2,
    parameter  int unsigned CAPACITY   [NUM_CLASSES] = '{default: 1 << UNIT_W},
    parameter  int unsigned RESERVE_W                = 6,
    localparam int unsigned CLASS_W                  = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input epoch_t                                  i_epoch,
    input logic                                    i_drain_valid,
    input epoch_t                                  i_drain_epoch,
    input logic                                    i_reserve_valid,
    input logic   [NUM_CLASSES-1:0][RESERVE_W-1:0] i_reserve_count,
    input logic                                    i_reserve_check,
    input logic                                    i_return_valid,
    input logic   [NUM_CLASSES-1:0][RESERVE_W-1:0] i_return_count,
    input logic   [NUM_CLASSES-1:0]                i_alloc,
    input logic                                    i_free_valid,
    input logic   [    CLASS_W-1:0]                i_free_class,
    input logic   [     UNIT_W-1:0]                i_free_unit,
    input logic                                    i_free_deferred,
    input logic   [            7:0]                i_select
);

  localparam int unsigned FETCH_DEPTH = 4;

  // outputs of the gold design
  logic gold_reserve_ready;
  logic gold_reserve_granted;
  logic gold_reserve_wait;
  logic gold_reserve_capacity;
  logic [NUM_CLASSES-1:0] gold_unit_valid;
  logic [NUM_CLASSES-1:0][UNIT_W-1:0] gold_unit;
  logic gold_free_ready;
  logic [31:0] gold_free_count;
  logic [31:0] gold_deferred_count;
  logic gold_corrected;
  logic gold_fatal;

  // outputs of the gate design
  logic gate_reserve_ready;
  logic gate_reserve_granted;
  logic gate_reserve_wait;
  logic gate_reserve_capacity;
  logic [NUM_CLASSES-1:0] gate_unit_valid;
  logic [NUM_CLASSES-1:0][UNIT_W-1:0] gate_unit;
  logic gate_free_ready;
  logic [31:0] gate_free_count;
  logic [31:0] gate_deferred_count;
  logic gate_corrected;
  logic gate_fatal;

  kl_node_alloc #(
      .NUM_CLASSES(NUM_CLASSES),
      .CAPACITY   (CAPACITY),
      .UNIT_W     (UNIT_W),
      .RESERVE_W  (RESERVE_W)
  ) u_gold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_epoch           (i_epoch),
      .i_drain_valid     (i_drain_valid),
      .i_drain_epoch     (i_drain_epoch),
      .i_reserve_valid   (i_reserve_valid),
      .o_reserve_ready   (gold_reserve_ready),
      .i_reserve_count   (i_reserve_count),
      .i_reserve_check   (i_reserve_check),
      .o_reserve_granted (gold_reserve_granted),
      .o_reserve_wait    (gold_reserve_wait),
      .o_reserve_capacity(gold_reserve_capacity),
      .i_return_valid    (i_return_valid),
      .i_return_count    (i_return_count),
      .o_unit_valid      (gold_unit_valid),
      .o_unit            (gold_unit),
      .i_alloc           (i_alloc),
      .i_free_valid      (i_free_valid),
      .o_free_ready      (gold_free_ready),
      .i_free_class      (i_free_class),
      .i_free_unit       (i_free_unit),
      .i_free_deferred   (i_free_deferred),
      .i_select          (i_select),
      .o_free_count      (gold_free_count),
      .o_deferred_count  (gold_deferred_count),
      .o_corrected       (gold_corrected),
      .o_fatal           (gold_fatal)
  );

  kl_node_alloc_gate #(
      .NUM_CLASSES(NUM_CLASSES),
      .CAPACITY   (CAPACITY),
      .UNIT_W     (UNIT_W),
      .RESERVE_W  (RESERVE_W)
  ) u_gate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_epoch           (i_epoch),
      .i_drain_valid     (i_drain_valid),
      .i_drain_epoch     (i_drain_epoch),
      .i_reserve_valid   (i_reserve_valid),
      .o_reserve_ready   (gate_reserve_ready),
      .i_reserve_count   (i_reserve_count),
      .i_reserve_check   (i_reserve_check),
      .o_reserve_granted (gate_reserve_granted),
      .o_reserve_wait    (gate_reserve_wait),
      .o_reserve_capacity(gate_reserve_capacity),
      .i_return_valid    (i_return_valid),
      .i_return_count    (i_return_count),
      .o_unit_valid      (gate_unit_valid),
      .o_unit            (gate_unit),
      .i_alloc           (i_alloc),
      .i_free_valid      (i_free_valid),
      .o_free_ready      (gate_free_ready),
      .i_free_class      (i_free_class),
      .i_free_unit       (i_free_unit),
      .i_free_deferred   (i_free_deferred),
      .i_select          (i_select),
      .o_free_count      (gate_free_count),
      .o_deferred_count  (gate_deferred_count),
      .o_corrected       (gate_corrected),
      .o_fatal           (gate_fatal)
  );

  // Both designs power up in the same arbitrary state and are reset in the first cycle. The
  // inputs are free after that.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // allocator registers
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
      assume (u_gold.active_r == u_gate.active_r);
      assume (u_gold.epoch_r == u_gate.epoch_r);
      assume (u_gold.epoch_seen_r == u_gate.epoch_seen_r);
      assume (u_gold.granted_r == u_gate.granted_r);
      assume (u_gold.wait_r == u_gate.wait_r);
      assume (u_gold.capacity_r == u_gate.capacity_r);
      assume (u_gold.free_count_r == u_gate.free_count_r);
      assume (u_gold.deferred_count_r == u_gate.deferred_count_r);
      assume (u_gold.corrected_r == u_gate.corrected_r);
      assume (u_gold.fatal_r == u_gate.fatal_r);
    end
  end

  // equal outputs once reset
  always_comb begin
    if (!first_r) begin
      assert (gold_reserve_ready == gate_reserve_ready);
      assert (gold_reserve_granted == gate_reserve_granted);
      assert (gold_reserve_wait == gate_reserve_wait);
      assert (gold_reserve_capacity == gate_reserve_capacity);
      assert (gold_unit_valid == gate_unit_valid);
      assert (gold_unit == gate_unit);
      assert (gold_free_ready == gate_free_ready);
      assert (gold_free_count == gate_free_count);
      assert (gold_deferred_count == gate_deferred_count);
      assert (gold_corrected == gate_corrected);
      assert (gold_fatal == gate_fatal);
    end
  end

  // Every register but epoch_seen_r stays equal. The copies differ in epoch_seen_r only from a
  // reset edge to the next edge, while every list is still in its reset state, so a close of the
  // gate copy moves an open count of zero into an empty slot.
  always_comb begin
    if (!first_r) begin
      assert (u_gold.active_r == u_gate.active_r);
      assert (u_gold.epoch_r == u_gate.epoch_r);
      assert (u_gold.granted_r == u_gate.granted_r);
      assert (u_gold.wait_r == u_gate.wait_r);
      assert (u_gold.capacity_r == u_gate.capacity_r);
      assert (u_gold.free_count_r == u_gate.free_count_r);
      assert (u_gold.deferred_count_r == u_gate.deferred_count_r);
      assert (u_gold.corrected_r == u_gate.corrected_r);
      assert (u_gold.fatal_r == u_gate.fatal_r);
      assert ((u_gold.epoch_seen_r == u_gate.epoch_seen_r) ||
              (!u_gold.epoch_seen_r && !u_gold.active_r));
    end
  end

  // list registers of each class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    always_comb begin
      if (first_r) begin
        assume (u_gold.g_class[c].u_free_list.tail_r == u_gate.g_class[c].u_free_list.tail_r);
        assume (u_gold.g_class[c].u_free_list.head_r == u_gate.g_class[c].u_free_list.head_r);
        assume (u_gold.g_class[c].u_free_list.fetchable_r ==
                u_gate.g_class[c].u_free_list.fetchable_r);
        assume (u_gold.g_class[c].u_free_list.deferred_r ==
                u_gate.g_class[c].u_free_list.deferred_r);
        assume (u_gold.g_class[c].u_free_list.open_r == u_gate.g_class[c].u_free_list.open_r);
        assume (u_gold.g_class[c].u_free_list.watermark_r ==
                u_gate.g_class[c].u_free_list.watermark_r);
        assume (u_gold.g_class[c].u_free_list.free_r == u_gate.g_class[c].u_free_list.free_r);
        assume (u_gold.g_class[c].u_free_list.available_r ==
                u_gate.g_class[c].u_free_list.available_r);
        assume (u_gold.g_class[c].u_free_list.reserved_r ==
                u_gate.g_class[c].u_free_list.reserved_r);
        assume (u_gold.g_class[c].u_free_list.allocated_r ==
                u_gate.g_class[c].u_free_list.allocated_r);
        assume (u_gold.g_class[c].u_free_list.buffer_count_r ==
                u_gate.g_class[c].u_free_list.buffer_count_r);
        assume (u_gold.g_class[c].u_free_list.fetch_r == u_gate.g_class[c].u_free_list.fetch_r);
        assume (u_gold.g_class[c].u_free_list.hungry_r == u_gate.g_class[c].u_free_list.hungry_r);
        assume (u_gold.g_class[c].u_free_list.u_ram.read_r ==
                u_gate.g_class[c].u_free_list.u_ram.read_r);
        assume (u_gold.g_class[c].u_free_list.u_ram.line_r ==
                u_gate.g_class[c].u_free_list.u_ram.line_r);
        assume (u_gold.g_class[c].u_free_list.u_ram.g_array.address_r ==
                u_gate.g_class[c].u_free_list.u_ram.g_array.address_r);
      end else begin
        assert (u_gold.g_class[c].u_free_list.tail_r == u_gate.g_class[c].u_free_list.tail_r);
        assert (u_gold.g_class[c].u_free_list.head_r == u_gate.g_class[c].u_free_list.head_r);
        assert (u_gold.g_class[c].u_free_list.fetchable_r ==
                u_gate.g_class[c].u_free_list.fetchable_r);
        assert (u_gold.g_class[c].u_free_list.deferred_r ==
                u_gate.g_class[c].u_free_list.deferred_r);
        assert (u_gold.g_class[c].u_free_list.open_r == u_gate.g_class[c].u_free_list.open_r);
        assert (u_gold.g_class[c].u_free_list.watermark_r ==
                u_gate.g_class[c].u_free_list.watermark_r);
        assert (u_gold.g_class[c].u_free_list.free_r == u_gate.g_class[c].u_free_list.free_r);
        assert (u_gold.g_class[c].u_free_list.available_r ==
                u_gate.g_class[c].u_free_list.available_r);
        assert (u_gold.g_class[c].u_free_list.reserved_r ==
                u_gate.g_class[c].u_free_list.reserved_r);
        assert (u_gold.g_class[c].u_free_list.allocated_r ==
                u_gate.g_class[c].u_free_list.allocated_r);
        assert (u_gold.g_class[c].u_free_list.buffer_count_r ==
                u_gate.g_class[c].u_free_list.buffer_count_r);
        assert (u_gold.g_class[c].u_free_list.fetch_r == u_gate.g_class[c].u_free_list.fetch_r);
        assert (u_gold.g_class[c].u_free_list.hungry_r == u_gate.g_class[c].u_free_list.hungry_r);
        assert (u_gold.g_class[c].u_free_list.u_ram.read_r ==
                u_gate.g_class[c].u_free_list.u_ram.read_r);
        assert (u_gold.g_class[c].u_free_list.u_ram.line_r ==
                u_gate.g_class[c].u_free_list.u_ram.line_r);
        assert (u_gold.g_class[c].u_free_list.u_ram.g_array.address_r ==
                u_gate.g_class[c].u_free_list.u_ram.g_array.address_r);

        // the open count and every slot are zero while the copies disagree on epoch_seen_r
        assert ((u_gold.epoch_seen_r == u_gate.epoch_seen_r) ||
                (u_gold.g_class[c].u_free_list.open_r == '0));
      end
    end

    for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_epoch
      always_comb begin
        if (first_r) begin
          assume (u_gold.g_class[c].u_free_list.closed_r[e] ==
                  u_gate.g_class[c].u_free_list.closed_r[e]);
        end else begin
          assert (u_gold.g_class[c].u_free_list.closed_r[e] ==
                  u_gate.g_class[c].u_free_list.closed_r[e]);
          assert ((u_gold.epoch_seen_r == u_gate.epoch_seen_r) ||
                  (u_gold.g_class[c].u_free_list.closed_r[e] == '0));
        end
      end
    end

    for (genvar i = 0; i < FETCH_DEPTH; i++) begin : g_buffer
      always_comb begin
        if (first_r) begin
          assume (u_gold.g_class[c].u_free_list.buffer_unit_r[i] ==
                  u_gate.g_class[c].u_free_list.buffer_unit_r[i]);
          assume (u_gold.g_class[c].u_free_list.buffer_error_r[i] ==
                  u_gate.g_class[c].u_free_list.buffer_error_r[i]);
        end else begin
          assert (u_gold.g_class[c].u_free_list.buffer_unit_r[i] ==
                  u_gate.g_class[c].u_free_list.buffer_unit_r[i]);
          assert (u_gold.g_class[c].u_free_list.buffer_error_r[i] ==
                  u_gate.g_class[c].u_free_list.buffer_error_r[i]);
        end
      end
    end

    for (genvar l = 0; l < CAPACITY[c]; l++) begin : g_line
      always_comb begin
        if (first_r) begin
          assume (u_gold.g_class[c].u_free_list.u_ram.mem_r[l] ==
                  u_gate.g_class[c].u_free_list.u_ram.mem_r[l]);
        end else begin
          assert (u_gold.g_class[c].u_free_list.u_ram.mem_r[l] ==
                  u_gate.g_class[c].u_free_list.u_ram.mem_r[l]);
        end
      end
    end
  end

endmodule
