module kl_free_list_lemma
  import kl_pkg::*;
#(
    parameter  int unsigned CAPACITY = 2,
    parameter  int unsigned COUNT_W  = 2,
    parameter  int unsigned UNITS    = 2,
    localparam int unsigned POINTER_W = (CAPACITY > 1) ? $clog2(CAPACITY) : 1,
    localparam int unsigned CHECK_W  = secded_check_w(POINTER_W),
    localparam int unsigned CODE_W   = POINTER_W + CHECK_W
) (
    input logic i_check,

    // epochs
    input epoch_t i_tracker_drain,
    input epoch_t i_alloc_rel,

    // list state
    input logic [POINTER_W-1:0] i_tail,
    input logic [POINTER_W-1:0] i_head,
    input logic [  COUNT_W-1:0] i_fetchable,
    input logic [  COUNT_W-1:0] i_deferred,
    input logic [  COUNT_W-1:0] i_open,
    input logic [  COUNT_W-1:0] i_closed            [NUM_EPOCHS],
    input logic [  COUNT_W-1:0] i_watermark,
    input logic [  COUNT_W-1:0] i_free,
    input logic [  COUNT_W-1:0] i_available,
    input logic [  COUNT_W-1:0] i_reserved,
    input logic [  COUNT_W-1:0] i_allocated,
    input logic [          2:0] i_buffer_count,
    input logic [          1:0] i_fetch,
    input logic [POINTER_W-1:0] i_buffer_unit       [4],
    input logic [   CODE_W-1:0] i_word              [CAPACITY],
    input logic                 i_ram_read,
    input logic [POINTER_W-1:0] i_ram_address,
    input logic [   CODE_W-1:0] i_ram_line,

    // shadow
    input logic [31:0] i_shadow_allocated_count,
    input logic [31:0] i_shadow_reserved,
    input logic [UNITS-1:0] i_shadow_allocated,
    input logic [UNITS-1:0][NUM_EPOCHS-1:0] i_shadow_blocking
);

  typedef logic [POINTER_W-1:0] position_t;
  typedef logic [COUNT_W-1:0] count_t;

  position_t ring_start;
  count_t pending;
  count_t ring_size;
  count_t group_end[NUM_EPOCHS];
  logic [CHECK_W-1:0] word_check[CAPACITY];
  position_t ring_position[CAPACITY];
  logic [CAPACITY-1:0] ring_live;
  logic [CAPACITY-1:0] ring_deferred;
  count_t deferred_index[CAPACITY];
  epoch_t tag_rel[CAPACITY];
  count_t occurrences[CAPACITY];
  logic [CAPACITY-1:0] unit_deferred;

  assign pending = count_t'(i_fetch[0]) + count_t'(i_fetch[1]);
  assign ring_size = pending + i_fetchable + i_deferred;
  assign ring_start = i_head - position_t'(pending);

  // deferred groups, oldest epoch first
  always_comb begin
    count_t sum;
    sum = '0;
    for (int unsigned j = 0; j < NUM_EPOCHS; j++) begin
      if (epoch_t'(j) < i_alloc_rel) sum = sum + i_closed[i_tracker_drain+epoch_t'(j)];
      else if (epoch_t'(j) == i_alloc_rel) sum = sum + i_open;
      group_end[j] = sum;
    end
  end

  // ring offsets
  for (genvar k = 0; k < CAPACITY; k++) begin : g_offset
    kl_secded_enc #(
        .DATA_W(POINTER_W)
    ) u_check (
        .i_data  (i_word[ring_position[k]][POINTER_W-1:0]),
        .i_poison(1'b0),
        .o_check (word_check[k])
    );

    assign ring_position[k] = ring_start + position_t'(k);
    assign ring_live[k] = count_t'(k) < ring_size;
    assign ring_deferred[k] = ring_live[k] && (count_t'(k) >= (pending + i_fetchable));
    assign deferred_index[k] = count_t'(k) - pending - i_fetchable;

    always_comb begin
      tag_rel[k] = epoch_t'(NUM_EPOCHS - 1);
      for (int j = NUM_EPOCHS - 1; j >= 0; j--) begin
        if (deferred_index[k] < group_end[j]) tag_rel[k] = epoch_t'(j);
      end
    end
  end

  // where each unit is
  always_comb begin
    for (int unsigned u = 0; u < CAPACITY; u++) begin
      occurrences[u]   = count_t'(i_shadow_allocated[u]) + count_t'(count_t'(u) >= i_watermark);
      unit_deferred[u] = 1'b0;
      for (int unsigned i = 0; i < 4; i++) begin
        if ((3'(i) < i_buffer_count) && (i_buffer_unit[i] == position_t'(u))) begin
          occurrences[u] = occurrences[u] + 1'b1;
        end
      end
      for (int unsigned k = 0; k < CAPACITY; k++) begin
        if (ring_live[k] && (i_word[ring_position[k]][POINTER_W-1:0] == position_t'(u))) begin
          occurrences[u] = occurrences[u] + 1'b1;
          if (ring_deferred[k]) unit_deferred[u] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_check) begin
      // counts, added without wrapping
      assert ((32'(i_free) <= CAPACITY) && (32'(i_deferred) <= CAPACITY) &&
              (32'(i_allocated) <= CAPACITY) && (32'(i_available) <= CAPACITY) &&
              (32'(i_reserved) <= CAPACITY) && (32'(i_fetchable) <= CAPACITY) &&
              (32'(i_open) <= CAPACITY) && (32'(i_watermark) <= CAPACITY) &&
              (i_buffer_count <= 3'd4));
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        assert (32'(i_closed[e]) <= CAPACITY);
      end
      assert ((32'(i_allocated) + 32'(i_free) + 32'(i_deferred)) == CAPACITY);
      assert ((32'(i_available) + 32'(i_reserved)) == 32'(i_free));
      assert (32'(i_free) == (CAPACITY - 32'(i_watermark) + 32'(i_fetchable) + 32'(pending)
                              + 32'(i_buffer_count)));
      assert (32'(i_deferred) == (32'(i_open) + 32'(i_closed[0]) + 32'(i_closed[1])
                                  + 32'(i_closed[2]) + 32'(i_closed[3])));
      assert ((32'(i_buffer_count) + 32'(pending)) <= 4);
      assert ((32'(pending) + 32'(i_fetchable) + 32'(i_deferred)) <= CAPACITY);
      assert (32'(i_allocated) == i_shadow_allocated_count);
      assert (32'(i_reserved) == i_shadow_reserved);

      // ring and read pipeline
      assert (i_tail == (ring_start + position_t'(ring_size)));
      assert (!i_fetch[0] || (i_ram_read && (i_ram_address == position_t'(i_head - 1'b1))));
      assert (!i_fetch[1] ||
              (i_ram_line == i_word[position_t'(i_head - 1'b1 - position_t'(i_fetch[0]))]));
      for (int unsigned k = 0; k < CAPACITY; k++) begin
        assert (!ring_live[k] ||
                (i_word[ring_position[k]][CODE_W-1:POINTER_W] == word_check[k]));
      end

      // every unit in exactly one place
      for (int unsigned u = 0; u < CAPACITY; u++) begin
        assert (occurrences[u] == count_t'(1));
      end

      // deferred groups lie inside the live epoch window
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        assert ((i_closed[e] == '0) || (epoch_t'(epoch_t'(e) - i_tracker_drain) < i_alloc_rel));
      end
      assert (group_end[NUM_EPOCHS-1] == i_deferred);

      // a unit blocked by lookups is deferred in a group no older than their epochs
      for (int unsigned u = 0; u < CAPACITY; u++) begin
        assert (unit_deferred[u] || (i_shadow_blocking[u] == '0));
      end
      for (int unsigned k = 0; k < CAPACITY; k++) begin
        for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
          assert (!ring_deferred[k] ||
                  !i_shadow_blocking[i_word[ring_position[k]][POINTER_W-1:0]][e] ||
                  (epoch_t'(epoch_t'(e) - i_tracker_drain) <= tag_rel[k]));
        end
      end
    end
  end

endmodule
