module kl_root_chain
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    parameter  int unsigned CHAIN_DEPTH = 256,
    parameter  int unsigned CHAINS      = 4,
    localparam int unsigned INDEX_W     = (CHAINS > 1) ? $clog2(CHAINS) : 1,
    localparam int unsigned LEVEL_W     = $clog2(CHAIN_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // open and close
    input  logic               i_open,
    input  logic [  VRF_W-1:0] i_open_vrf,
    input  logic               i_close,
    input  logic [INDEX_W-1:0] i_close_index,
    output logic               o_full,

    // lookup for the publisher's current vrf
    input  logic [  VRF_W-1:0] i_lookup_vrf,
    output logic               o_lookup_hit,
    output logic [INDEX_W-1:0] o_lookup_index,
    output logic [LEVEL_W-1:0] o_lookup_level,

    // units from the change engine
    input  logic         i_chain_valid,
    output logic         o_chain_ready,
    input  chain_entry_t i_chain,

    // units from the publisher
    input  logic               i_push_valid,
    output logic               o_push_ready,
    input  logic [INDEX_W-1:0] i_push_index,
    input  logic [CLASS_W-1:0] i_push_class,
    input  logic [ UNIT_W-1:0] i_push_unit,

    // drain of one chain at commit
    input  logic               i_drain_start,
    input  logic [INDEX_W-1:0] i_drain_index,
    output logic               o_unit_valid,
    input  logic               i_unit_ready,
    output logic [CLASS_W-1:0] o_unit_class,
    output logic [ UNIT_W-1:0] o_unit,
    output logic               o_unit_error,
    output logic               o_drain_done,

    // memory errors
    output logic o_ecc_corrected,
    output logic o_ecc_uncorrectable
);

  localparam int unsigned POINTER_W = $clog2(CHAIN_DEPTH);
  localparam int unsigned ENTRY_W = CLASS_W + UNIT_W;
  localparam int unsigned DEPTH = CHAINS * CHAIN_DEPTH;

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_READ,
    DRAIN_WAIT,
    DRAIN_OFFER
  } drain_e;

  logic running_r;

  // chain slots
  logic [CHAINS-1:0] open_r;
  logic [VRF_W-1:0] vrf_r[CHAINS];
  logic [POINTER_W-1:0] head_r[CHAINS];
  logic [POINTER_W-1:0] tail_r[CHAINS];
  logic [LEVEL_W-1:0] level_r[CHAINS];
  logic [INDEX_W-1:0] free_index;

  // lookups
  logic [CHAINS-1:0] lookup_match;
  logic [CHAINS-1:0] engine_match;
  logic engine_hit;
  logic [INDEX_W-1:0] engine_index;

  // ram port users
  logic engine_push;
  logic publisher_push;
  logic push;
  logic [INDEX_W-1:0] push_index;
  logic [ENTRY_W-1:0] push_entry;
  logic drain_read;
  logic pop;

  // drain
  drain_e drain_r;
  logic [INDEX_W-1:0] drain_index_r;
  logic [1:0] wait_r;
  logic [ENTRY_W-1:0] unit_r;
  logic unit_error_r;
  logic drain_done_r;

  // ram
  logic ram_en;
  logic [$clog2(DEPTH)-1:0] ram_addr;
  logic [ENTRY_W-1:0] ram_rdata;
  logic ram_corrected;
  logic ram_uncorrectable;
  logic ecc_corrected_r;
  logic ecc_uncorrectable_r;

  function automatic logic [INDEX_W-1:0] first_index(logic [CHAINS-1:0] set);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int unsigned c = CHAINS; c > 0; c--) begin
      if (set[c-1]) index = INDEX_W'(c - 1);
    end
    return index;
  endfunction

  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;
  end

  // lookups
  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      lookup_match[c] = open_r[c] && (vrf_r[c] == i_lookup_vrf);
      engine_match[c] = open_r[c] && (vrf_r[c] == i_chain.vrf);
    end
  end

  assign o_lookup_hit = lookup_match != '0;
  assign o_lookup_index = first_index(lookup_match);
  assign o_lookup_level = level_r[o_lookup_index];
  assign o_full = &open_r;
  assign free_index = first_index(~open_r);
  assign engine_hit = engine_match != '0;
  assign engine_index = first_index(engine_match);

  // The drain owns the ram while it runs, and the publisher's own pushes come first otherwise.
  // A unit handed over for a vrf without a transaction is taken and reported, so the engine
  // never hangs on it.
  assign o_push_ready = running_r && i_rst_n && (drain_r == DRAIN_IDLE);
  assign publisher_push = i_push_valid && o_push_ready;
  assign o_chain_ready = running_r && i_rst_n && (drain_r == DRAIN_IDLE) && !i_push_valid &&
      (!engine_hit || (level_r[engine_index] != LEVEL_W'(CHAIN_DEPTH)));
  assign engine_push = i_chain_valid && o_chain_ready && engine_hit;

  assign push = publisher_push || engine_push;
  assign push_index = publisher_push ? i_push_index : engine_index;
  assign push_entry = publisher_push ? {i_push_class, i_push_unit} :
      {i_chain.unit_class, i_chain.unit};

  // slot state
  assign drain_read = drain_r == DRAIN_READ;
  assign pop = (drain_r == DRAIN_OFFER) && i_unit_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      for (int unsigned c = 0; c < CHAINS; c++) begin
        head_r[c]  <= '0;
        tail_r[c]  <= '0;
        level_r[c] <= '0;
      end
    end else begin
      if (i_open) begin
        open_r[free_index]  <= 1'b1;
        head_r[free_index]  <= '0;
        tail_r[free_index]  <= '0;
        level_r[free_index] <= '0;
      end
      if (i_close) open_r[i_close_index] <= 1'b0;
      if (push) begin
        tail_r[push_index]  <= tail_r[push_index] + POINTER_W'(1);
        level_r[push_index] <= level_r[push_index] + LEVEL_W'(1);
      end
      if (pop) begin
        head_r[drain_index_r]  <= head_r[drain_index_r] + POINTER_W'(1);
        level_r[drain_index_r] <= level_r[drain_index_r] - LEVEL_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_open) vrf_r[free_index] <= i_open_vrf;
  end

  // drain, one unit read and offered at a time
  always_ff @(posedge i_clk) begin
    drain_done_r <= 1'b0;
    if (!i_rst_n) begin
      drain_r <= DRAIN_IDLE;
      wait_r  <= '0;
    end else begin
      unique case (drain_r)
        DRAIN_IDLE: begin
          if (i_drain_start) begin
            drain_index_r <= i_drain_index;
            if (level_r[i_drain_index] != '0) begin
              drain_r <= DRAIN_READ;
            end else begin
              drain_done_r <= 1'b1;
            end
          end
        end
        DRAIN_READ: begin
          drain_r <= DRAIN_WAIT;
          wait_r  <= 2'd1;
        end
        DRAIN_WAIT: begin
          if (wait_r == '0) drain_r <= DRAIN_OFFER;
          else wait_r <= wait_r - 2'd1;
        end
        DRAIN_OFFER: begin
          if (i_unit_ready) begin
            if (level_r[drain_index_r] == LEVEL_W'(1)) begin
              drain_r <= DRAIN_IDLE;
              drain_done_r <= 1'b1;
            end else begin
              drain_r <= DRAIN_READ;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((drain_r == DRAIN_WAIT) && (wait_r == '0)) begin
      unit_r <= ram_rdata;
      unit_error_r <= ram_uncorrectable;
    end
  end

  assign o_unit_valid = drain_r == DRAIN_OFFER;
  assign o_unit_class = unit_r[ENTRY_W-1:UNIT_W];
  assign o_unit = unit_r[UNIT_W-1:0];
  assign o_unit_error = unit_error_r;
  assign o_drain_done = drain_done_r;

  // chain ram, chain c at lines c * CHAIN_DEPTH upwards
  assign ram_en = push || drain_read;
  assign ram_addr = push ? {push_index, tail_r[push_index]} :
      {drain_index_r, head_r[drain_index_r]};

  kl_ram #(
      .DEPTH (DEPTH),
      .WORDS (1),
      .WORD_W(ENTRY_W)
  ) u_chain_ram (
      .i_clk          (i_clk),
      .i_en           (ram_en),
      .i_we           (push),
      .i_addr         (ram_addr),
      .i_wdata        (push_entry),
      .i_wmask        (1'b1),
      .i_poison       (1'b0),
      .o_rdata        (ram_rdata),
      .o_corrected    (ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    ecc_corrected_r <= (drain_r == DRAIN_WAIT) && (wait_r == '0) && ram_corrected;
    ecc_uncorrectable_r <= (drain_r == DRAIN_WAIT) && (wait_r == '0) && ram_uncorrectable;
    if (!i_rst_n) begin
      ecc_corrected_r <= 1'b0;
      ecc_uncorrectable_r <= 1'b0;
    end
  end

  assign o_ecc_corrected = ecc_corrected_r;
  assign o_ecc_uncorrectable = ecc_uncorrectable_r;

  // configuration checks
  if ((CHAIN_DEPTH & (CHAIN_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("CHAIN_DEPTH must be a power of two");
  end

  // assertions
`ifndef SYNTHESIS
  a_open_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open |-> !o_full);

  a_open_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open |-> !((lookup_match != '0) && (i_lookup_vrf == i_open_vrf)));

  a_close_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close |-> open_r[i_close_index] && (level_r[i_close_index] == '0) &&
      (drain_r == DRAIN_IDLE));

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> open_r[push_index] && (level_r[push_index] != LEVEL_W'(CHAIN_DEPTH)));

  a_no_orphan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chain_valid && o_chain_ready |-> engine_hit);

  a_drain_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start |-> (drain_r == DRAIN_IDLE) && open_r[i_drain_index]);

  a_unit_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unit_valid && !i_unit_ready |=> o_unit_valid && $stable(
      {o_unit_class, o_unit}
  ));

  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_level <= LEVEL_W'(CHAIN_DEPTH));
`endif

endmodule
