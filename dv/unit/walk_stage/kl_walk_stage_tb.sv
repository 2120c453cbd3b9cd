module kl_walk_stage_tb;
  import kl_pkg::*;
  import kl_walk_stage_tb_pkg::*;

  parameter int unsigned STAGE = 1;
  parameter int unsigned FENCE_LINES = 96;
  parameter int unsigned RUN_LINES = 1500;
  parameter int unsigned LEAF_LINES = 160;

  localparam int unsigned FENCE_ADDR_W = (FENCE_LINES > 1) ? $clog2(FENCE_LINES) : 1;
  localparam int unsigned RUN_ADDR_W = (RUN_LINES > 1) ? $clog2(RUN_LINES) : 1;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kl_walk_stage_if vif (.clk(clk));

  kl_walk_stage #(
      .STAGE      (STAGE),
      .FENCE_LINES(FENCE_LINES),
      .RUN_LINES  (RUN_LINES),
      .LEAF_LINES (LEAF_LINES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (vif.rst_n),
      .i_slot             (vif.slot),
      .i_init_active      (vif.init_active),
      .i_init_index       (vif.init_index),
      .i_token            (vif.token_in),
      .o_token            (vif.token_out),
      .i_fence_slot_valid (vif.fence_slot_valid),
      .i_fence_slot_write (vif.fence_slot_write),
      .i_fence_slot_addr  (FENCE_ADDR_W'(vif.fence_slot_addr)),
      .i_fence_slot_wdata (vif.fence_slot_wdata),
      .i_fence_slot_wmask (vif.fence_slot_wmask),
      .i_fence_slot_poison(vif.fence_slot_poison),
      .o_fence_slot_rvalid(vif.fence_slot_rvalid),
      .o_fence_slot_rdata (vif.fence_slot_rdata),
      .o_fence_slot_rerror(vif.fence_slot_rerror),
      .i_run_slot_valid   (vif.run_slot_valid),
      .i_run_slot_write   (vif.run_slot_write),
      .i_run_slot_addr    (RUN_ADDR_W'(vif.run_slot_addr)),
      .i_run_slot_wdata   (vif.run_slot_wdata),
      .i_run_slot_wmask   (vif.run_slot_wmask),
      .i_run_slot_poison  (vif.run_slot_poison),
      .o_run_slot_rvalid  (vif.run_slot_rvalid),
      .o_run_slot_rdata   (vif.run_slot_rdata),
      .o_run_slot_rerror  (vif.run_slot_rerror),
      .i_leaf_slot_valid  (vif.leaf_slot_valid),
      .i_leaf_slot_write  (vif.leaf_slot_write),
      .i_leaf_slot_addr   (vif.leaf_slot_addr),
      .i_leaf_slot_wdata  (vif.leaf_slot_wdata),
      .i_leaf_slot_wmask  (vif.leaf_slot_wmask),
      .i_leaf_slot_poison (vif.leaf_slot_poison),
      .o_leaf_slot_rvalid (vif.leaf_slot_rvalid),
      .o_leaf_slot_rdata  (vif.leaf_slot_rdata),
      .o_leaf_slot_rerror (vif.leaf_slot_rerror),
      .o_ecc              (vif.ecc)
  );

  // ram ports, observed to check the read cycles and that inactive tokens read nothing
  assign vif.fence_ram_en = u_dut.u_fence_ram.i_en;
  assign vif.fence_ram_we = u_dut.u_fence_ram.i_we;
  assign vif.fence_ram_addr = LINE_W'(u_dut.u_fence_ram.i_addr);
  assign vif.run_ram_en = u_dut.u_run_ram.i_en;
  assign vif.run_ram_we = u_dut.u_run_ram.i_we;
  assign vif.run_ram_addr = LINE_W'(u_dut.u_run_ram.i_addr);
  assign vif.leaf_ram_en = u_dut.u_leaf_ram.i_en;
  assign vif.leaf_ram_we = u_dut.u_leaf_ram.i_we;
  assign vif.leaf_ram_addr = LINE_W'(u_dut.u_leaf_ram.i_addr);

  class kl_walk_stage_backdoor extends kl_walk_backdoor;
    virtual function void write(memory_e memory, int unsigned line, image_t image);
      case (memory)
        MEMORY_FENCE: u_dut.u_fence_ram.mem_r[line] = image;
        MEMORY_RUN: u_dut.u_run_ram.mem_r[line] = image;
        default: u_dut.u_leaf_ram.mem_r[line] = image[LEAF_IMAGE_W-1:0];
      endcase
    endfunction

    virtual function image_t read(memory_e memory, int unsigned line);
      case (memory)
        MEMORY_FENCE: return u_dut.u_fence_ram.mem_r[line];
        MEMORY_RUN: return u_dut.u_run_ram.mem_r[line];
        default: return image_t'(u_dut.u_leaf_ram.mem_r[line]);
      endcase
    endfunction
  endclass

  initial begin
    kl_walk_stage_backdoor backdoor;
    kl_walk_test test;
    int unsigned seed;
    int unsigned tokens;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tokens=%d", tokens)) tokens = 6000;
    $display("walk stage %0d, seed %0d", STAGE, seed);
    void'($urandom(seed));
    backdoor = new;
    test = new(vif, backdoor, STAGE, FENCE_LINES, RUN_LINES, LEAF_LINES);
    test.run(tokens);
    $finish(0);
  end

endmodule
