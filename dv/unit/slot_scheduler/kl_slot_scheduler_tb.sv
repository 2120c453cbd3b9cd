module kl_slot_scheduler_tb;
  import kl_pkg::*;
  import kl_slot_pkg::*;
  import kl_slot_scheduler_tb_pkg::*;

  localparam int unsigned DESCRIPTOR_ADDR_W = 12;
  localparam int unsigned ROOT_FENCE_ADDR_W = $clog2(TB_ROOT_FENCE_LINES);
  localparam int unsigned ROOT_RUN_ADDR_W = $clog2(TB_ROOT_RUN_LINES);
  localparam int unsigned NODE_WORDS = 4;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kl_slot_scheduler_if vif (.clk(clk));

  // named ports of the scheduler
  logic descriptor_valid;
  logic descriptor_write;
  logic [DESCRIPTOR_ADDR_W-1:0] descriptor_addr;
  descriptor_t descriptor_wdata;
  logic descriptor_wmask;
  logic descriptor_poison;
  logic root_fence_valid;
  logic root_fence_write;
  logic [ROOT_FENCE_ADDR_W-1:0] root_fence_addr;
  root_fence_line_t root_fence_wdata;
  logic [NODE_WORDS-1:0] root_fence_wmask;
  logic [NODE_WORDS-1:0] root_fence_poison;
  logic root_run_valid;
  logic root_run_write;
  logic [ROOT_RUN_ADDR_W-1:0] root_run_addr;
  logic [ROOT_RUN_LINE_W-1:0] root_run_wdata;
  logic [NODE_WORDS-1:0] root_run_wmask;
  logic [NODE_WORDS-1:0] root_run_poison;
  logic direct_valid;
  logic [1:0] direct_root;
  logic direct_write;
  logic [ROOT_BITS-1:0] direct_addr;
  direct_entry_t direct_wdata;
  logic direct_wmask;
  logic direct_poison;
  logic [NUM_WALK_STAGES-1:0] fence_valid;
  logic [NUM_WALK_STAGES-1:0] fence_write;
  logic [NUM_WALK_STAGES-1:0][LINE_W-1:0] fence_addr;
  logic [NUM_WALK_STAGES-1:0][FENCE_LINE_W-1:0] fence_wdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] fence_wmask;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] fence_poison;
  logic [NUM_WALK_STAGES-1:0] run_valid;
  logic [NUM_WALK_STAGES-1:0] run_write;
  logic [NUM_WALK_STAGES-1:0][LINE_W-1:0] run_addr;
  logic [NUM_WALK_STAGES-1:0][RUN_LINE_W-1:0] run_wdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] run_wmask;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] run_poison;
  logic [NUM_WALK_STAGES-1:0] fence_rvalid;
  logic [NUM_WALK_STAGES-1:0][FENCE_LINE_W-1:0] fence_rdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] fence_rerror;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] fence_rcorrected;
  logic [NUM_WALK_STAGES-1:0] run_rvalid;
  logic [NUM_WALK_STAGES-1:0][RUN_LINE_W-1:0] run_rdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] run_rerror;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] run_rcorrected;
  logic [NUM_WALK_STAGES-1:0] leaf_valid;
  logic [NUM_WALK_STAGES-1:0] leaf_write;
  logic [NUM_WALK_STAGES-1:0][LINE_W-1:0] leaf_addr;
  logic [NUM_WALK_STAGES-1:0][LEAF_LINE_W-1:0] leaf_wdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] leaf_wmask;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] leaf_poison;
  logic [NUM_WALK_STAGES-1:0] leaf_rvalid;
  logic [NUM_WALK_STAGES-1:0][LEAF_LINE_W-1:0] leaf_rdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] leaf_rerror;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] leaf_rcorrected;
  logic ecmp_valid;
  logic ecmp_write;
  logic [ECMP_GROUP_W-1:0] ecmp_addr;
  ecmp_line_t ecmp_wdata;
  logic [SLOT_WORDS-1:0] ecmp_wmask;
  logic [SLOT_WORDS-1:0] ecmp_poison;
  logic next_hop_valid;
  logic next_hop_write;
  logic [NEXT_HOP_W-1:0] next_hop_addr;
  next_hop_entry_t next_hop_wdata;
  logic next_hop_wmask;
  logic next_hop_poison;

  kl_slot_scheduler #(
      .ROOT_FENCE_LINES (TB_ROOT_FENCE_LINES),
      .ROOT_RUN_LINES   (TB_ROOT_RUN_LINES),
      .STAGE_FENCE_LINES(TB_STAGE_FENCE_LINES),
      .STAGE_RUN_LINES  (TB_STAGE_RUN_LINES),
      .STAGE_LEAF_LINES (TB_STAGE_LEAF_LINES),
      .QUEUE_DEPTH      (TB_QUEUE_DEPTH),
      .FLIP_DEPTH       (TB_FLIP_DEPTH)
  ) u_dut (
      .i_clk                       (clk),
      .i_rst_n                     (vif.rst_n),
      .i_slot                      (vif.slot),
      .i_init_active               (vif.init_active),
      .i_req_valid                 (vif.req_valid),
      .o_req_ready                 (vif.req_ready),
      .i_req                       (vif.req),
      .o_rsp_valid                 (vif.rsp_valid),
      .o_rsp                       (vif.rsp),
      .i_flip_req_valid            (vif.flip_req_valid),
      .o_flip_req_ready            (vif.flip_req_ready),
      .i_flip_req_vrf              (vif.flip_req_vrf),
      .o_flip_valid                (vif.flip_valid),
      .o_flip_vrf                  (vif.flip_vrf),
      .o_descriptor_slot_valid     (descriptor_valid),
      .o_descriptor_slot_write     (descriptor_write),
      .o_descriptor_slot_addr      (descriptor_addr),
      .o_descriptor_slot_wdata     (descriptor_wdata),
      .o_descriptor_slot_wmask     (descriptor_wmask),
      .o_descriptor_slot_poison    (descriptor_poison),
      .i_descriptor_slot_rvalid    (vif.mem_rvalid[SLOT_MEM_DESCRIPTOR]),
      .i_descriptor_slot_rdata     (vif.mem_rdata[SLOT_MEM_DESCRIPTOR][DESCRIPTOR_W-1:0]),
      .i_descriptor_slot_rerror    (vif.mem_rerror[SLOT_MEM_DESCRIPTOR][0]),
      .i_descriptor_slot_rcorrected(vif.mem_rcorrected[SLOT_MEM_DESCRIPTOR][0]),
      .o_root_fence_slot_valid     (root_fence_valid),
      .o_root_fence_slot_write     (root_fence_write),
      .o_root_fence_slot_addr      (root_fence_addr),
      .o_root_fence_slot_wdata     (root_fence_wdata),
      .o_root_fence_slot_wmask     (root_fence_wmask),
      .o_root_fence_slot_poison    (root_fence_poison),
      .i_root_fence_slot_rvalid    (vif.mem_rvalid[SLOT_MEM_ROOT_FENCE]),
      .i_root_fence_slot_rdata     (vif.mem_rdata[SLOT_MEM_ROOT_FENCE][ROOT_FENCE_LINE_W-1:0]),
      .i_root_fence_slot_rerror    (vif.mem_rerror[SLOT_MEM_ROOT_FENCE][NODE_WORDS-1:0]),
      .i_root_fence_slot_rcorrected(vif.mem_rcorrected[SLOT_MEM_ROOT_FENCE][NODE_WORDS-1:0]),
      .o_root_run_slot_valid       (root_run_valid),
      .o_root_run_slot_write       (root_run_write),
      .o_root_run_slot_addr        (root_run_addr),
      .o_root_run_slot_wdata       (root_run_wdata),
      .o_root_run_slot_wmask       (root_run_wmask),
      .o_root_run_slot_poison      (root_run_poison),
      .i_root_run_slot_rvalid      (vif.mem_rvalid[SLOT_MEM_ROOT_RUN]),
      .i_root_run_slot_rdata       (vif.mem_rdata[SLOT_MEM_ROOT_RUN][ROOT_RUN_LINE_W-1:0]),
      .i_root_run_slot_rerror      (vif.mem_rerror[SLOT_MEM_ROOT_RUN][NODE_WORDS-1:0]),
      .i_root_run_slot_rcorrected  (vif.mem_rcorrected[SLOT_MEM_ROOT_RUN][NODE_WORDS-1:0]),
      .o_direct_slot_valid         (direct_valid),
      .o_direct_slot_root          (direct_root),
      .o_direct_slot_write         (direct_write),
      .o_direct_slot_addr          (direct_addr),
      .o_direct_slot_wdata         (direct_wdata),
      .o_direct_slot_wmask         (direct_wmask),
      .o_direct_slot_poison        (direct_poison),
      .i_direct_slot_rvalid        (vif.mem_rvalid[SLOT_MEM_DIRECT]),
      .i_direct_slot_rdata         (vif.mem_rdata[SLOT_MEM_DIRECT][DIRECT_ENTRY_W-1:0]),
      .i_direct_slot_rerror        (vif.mem_rerror[SLOT_MEM_DIRECT][0]),
      .i_direct_slot_rcorrected    (vif.mem_rcorrected[SLOT_MEM_DIRECT][0]),
      .o_walk_fence_slot_valid     (fence_valid),
      .o_walk_fence_slot_write     (fence_write),
      .o_walk_fence_slot_addr      (fence_addr),
      .o_walk_fence_slot_wdata     (fence_wdata),
      .o_walk_fence_slot_wmask     (fence_wmask),
      .o_walk_fence_slot_poison    (fence_poison),
      .i_walk_fence_slot_rvalid    (fence_rvalid),
      .i_walk_fence_slot_rdata     (fence_rdata),
      .i_walk_fence_slot_rerror    (fence_rerror),
      .i_walk_fence_slot_rcorrected(fence_rcorrected),
      .o_walk_run_slot_valid       (run_valid),
      .o_walk_run_slot_write       (run_write),
      .o_walk_run_slot_addr        (run_addr),
      .o_walk_run_slot_wdata       (run_wdata),
      .o_walk_run_slot_wmask       (run_wmask),
      .o_walk_run_slot_poison      (run_poison),
      .i_walk_run_slot_rvalid      (run_rvalid),
      .i_walk_run_slot_rdata       (run_rdata),
      .i_walk_run_slot_rerror      (run_rerror),
      .i_walk_run_slot_rcorrected  (run_rcorrected),
      .o_walk_leaf_slot_valid      (leaf_valid),
      .o_walk_leaf_slot_write      (leaf_write),
      .o_walk_leaf_slot_addr       (leaf_addr),
      .o_walk_leaf_slot_wdata      (leaf_wdata),
      .o_walk_leaf_slot_wmask      (leaf_wmask),
      .o_walk_leaf_slot_poison     (leaf_poison),
      .i_walk_leaf_slot_rvalid     (leaf_rvalid),
      .i_walk_leaf_slot_rdata      (leaf_rdata),
      .i_walk_leaf_slot_rerror     (leaf_rerror),
      .i_walk_leaf_slot_rcorrected (leaf_rcorrected),
      .o_ecmp_slot_valid           (ecmp_valid),
      .o_ecmp_slot_write           (ecmp_write),
      .o_ecmp_slot_addr            (ecmp_addr),
      .o_ecmp_slot_wdata           (ecmp_wdata),
      .o_ecmp_slot_wmask           (ecmp_wmask),
      .o_ecmp_slot_poison          (ecmp_poison),
      .i_ecmp_slot_rvalid          (vif.mem_rvalid[SLOT_MEM_ECMP]),
      .i_ecmp_slot_rdata           (vif.mem_rdata[SLOT_MEM_ECMP]),
      .i_ecmp_slot_rerror          (vif.mem_rerror[SLOT_MEM_ECMP]),
      .i_ecmp_slot_rcorrected      (vif.mem_rcorrected[SLOT_MEM_ECMP]),
      .o_next_hop_slot_valid       (next_hop_valid),
      .o_next_hop_slot_write       (next_hop_write),
      .o_next_hop_slot_addr        (next_hop_addr),
      .o_next_hop_slot_wdata       (next_hop_wdata),
      .o_next_hop_slot_wmask       (next_hop_wmask),
      .o_next_hop_slot_poison      (next_hop_poison),
      .i_next_hop_slot_rvalid      (vif.mem_rvalid[SLOT_MEM_NEXT_HOP]),
      .i_next_hop_slot_rdata       (vif.mem_rdata[SLOT_MEM_NEXT_HOP][NEXT_HOP_ENTRY_W-1:0]),
      .i_next_hop_slot_rerror      (vif.mem_rerror[SLOT_MEM_NEXT_HOP][0]),
      .i_next_hop_slot_rcorrected  (vif.mem_rcorrected[SLOT_MEM_NEXT_HOP][0]),
      .o_ecc                       (vif.ecc)
  );

  // gather the named ports into arrays indexed by memory
  always_comb begin
    vif.mem_valid = '0;
    vif.mem_write = '0;
    vif.mem_addr = '0;
    vif.mem_wdata = '0;
    vif.mem_wmask = '0;
    vif.mem_poison = '0;

    vif.mem_valid[SLOT_MEM_DESCRIPTOR] = descriptor_valid;
    vif.mem_write[SLOT_MEM_DESCRIPTOR] = descriptor_write;
    vif.mem_addr[SLOT_MEM_DESCRIPTOR] = SLOT_ADDR_W'(descriptor_addr);
    vif.mem_wdata[SLOT_MEM_DESCRIPTOR] = SLOT_DATA_W'(descriptor_wdata);
    vif.mem_wmask[SLOT_MEM_DESCRIPTOR] = SLOT_WORDS'(descriptor_wmask);
    vif.mem_poison[SLOT_MEM_DESCRIPTOR] = SLOT_WORDS'(descriptor_poison);

    vif.mem_valid[SLOT_MEM_ROOT_FENCE] = root_fence_valid;
    vif.mem_write[SLOT_MEM_ROOT_FENCE] = root_fence_write;
    vif.mem_addr[SLOT_MEM_ROOT_FENCE] = SLOT_ADDR_W'(root_fence_addr);
    vif.mem_wdata[SLOT_MEM_ROOT_FENCE] = SLOT_DATA_W'(root_fence_wdata);
    vif.mem_wmask[SLOT_MEM_ROOT_FENCE] = SLOT_WORDS'(root_fence_wmask);
    vif.mem_poison[SLOT_MEM_ROOT_FENCE] = SLOT_WORDS'(root_fence_poison);

    vif.mem_valid[SLOT_MEM_ROOT_RUN] = root_run_valid;
    vif.mem_write[SLOT_MEM_ROOT_RUN] = root_run_write;
    vif.mem_addr[SLOT_MEM_ROOT_RUN] = SLOT_ADDR_W'(root_run_addr);
    vif.mem_wdata[SLOT_MEM_ROOT_RUN] = SLOT_DATA_W'(root_run_wdata);
    vif.mem_wmask[SLOT_MEM_ROOT_RUN] = SLOT_WORDS'(root_run_wmask);
    vif.mem_poison[SLOT_MEM_ROOT_RUN] = SLOT_WORDS'(root_run_poison);

    vif.mem_valid[SLOT_MEM_DIRECT] = direct_valid;
    vif.mem_write[SLOT_MEM_DIRECT] = direct_write;
    vif.mem_addr[SLOT_MEM_DIRECT] = {direct_root, direct_addr};
    vif.mem_wdata[SLOT_MEM_DIRECT] = SLOT_DATA_W'(direct_wdata);
    vif.mem_wmask[SLOT_MEM_DIRECT] = SLOT_WORDS'(direct_wmask);
    vif.mem_poison[SLOT_MEM_DIRECT] = SLOT_WORDS'(direct_poison);

    for (int unsigned k = 0; k < NUM_WALK_STAGES; k++) begin
      vif.mem_valid[slot_memory_walk_fence(k+1)] = fence_valid[k];
      vif.mem_write[slot_memory_walk_fence(k+1)] = fence_write[k];
      vif.mem_addr[slot_memory_walk_fence(k+1)] = SLOT_ADDR_W'(fence_addr[k]);
      vif.mem_wdata[slot_memory_walk_fence(k+1)] = SLOT_DATA_W'(fence_wdata[k]);
      vif.mem_wmask[slot_memory_walk_fence(k+1)] = SLOT_WORDS'(fence_wmask[k]);
      vif.mem_poison[slot_memory_walk_fence(k+1)] = SLOT_WORDS'(fence_poison[k]);
      vif.mem_valid[slot_memory_walk_run(k+1)] = run_valid[k];
      vif.mem_write[slot_memory_walk_run(k+1)] = run_write[k];
      vif.mem_addr[slot_memory_walk_run(k+1)] = SLOT_ADDR_W'(run_addr[k]);
      vif.mem_wdata[slot_memory_walk_run(k+1)] = SLOT_DATA_W'(run_wdata[k]);
      vif.mem_wmask[slot_memory_walk_run(k+1)] = SLOT_WORDS'(run_wmask[k]);
      vif.mem_poison[slot_memory_walk_run(k+1)] = SLOT_WORDS'(run_poison[k]);
      fence_rvalid[k] = vif.mem_rvalid[slot_memory_walk_fence(k+1)];
      fence_rdata[k] = vif.mem_rdata[slot_memory_walk_fence(k+1)][FENCE_LINE_W-1:0];
      fence_rerror[k] = vif.mem_rerror[slot_memory_walk_fence(k+1)][NODE_WORDS-1:0];
      fence_rcorrected[k] = vif.mem_rcorrected[slot_memory_walk_fence(k+1)][NODE_WORDS-1:0];
      run_rvalid[k] = vif.mem_rvalid[slot_memory_walk_run(k+1)];
      run_rdata[k] = vif.mem_rdata[slot_memory_walk_run(k+1)][RUN_LINE_W-1:0];
      run_rerror[k] = vif.mem_rerror[slot_memory_walk_run(k+1)][NODE_WORDS-1:0];
      run_rcorrected[k] = vif.mem_rcorrected[slot_memory_walk_run(k+1)][NODE_WORDS-1:0];
      vif.mem_valid[slot_memory_walk_leaf(k+1)] = leaf_valid[k];
      vif.mem_write[slot_memory_walk_leaf(k+1)] = leaf_write[k];
      vif.mem_addr[slot_memory_walk_leaf(k+1)] = SLOT_ADDR_W'(leaf_addr[k]);
      vif.mem_wdata[slot_memory_walk_leaf(k+1)] = SLOT_DATA_W'(leaf_wdata[k]);
      vif.mem_wmask[slot_memory_walk_leaf(k+1)] = SLOT_WORDS'(leaf_wmask[k]);
      vif.mem_poison[slot_memory_walk_leaf(k+1)] = SLOT_WORDS'(leaf_poison[k]);
      leaf_rvalid[k] = vif.mem_rvalid[slot_memory_walk_leaf(k+1)];
      leaf_rdata[k] = vif.mem_rdata[slot_memory_walk_leaf(k+1)][LEAF_LINE_W-1:0];
      leaf_rerror[k] = vif.mem_rerror[slot_memory_walk_leaf(k+1)][NODE_WORDS-1:0];
      leaf_rcorrected[k] = vif.mem_rcorrected[slot_memory_walk_leaf(k+1)][NODE_WORDS-1:0];
    end

    vif.mem_valid[SLOT_MEM_ECMP] = ecmp_valid;
    vif.mem_write[SLOT_MEM_ECMP] = ecmp_write;
    vif.mem_addr[SLOT_MEM_ECMP] = SLOT_ADDR_W'(ecmp_addr);
    vif.mem_wdata[SLOT_MEM_ECMP] = ecmp_wdata;
    vif.mem_wmask[SLOT_MEM_ECMP] = ecmp_wmask;
    vif.mem_poison[SLOT_MEM_ECMP] = ecmp_poison;

    vif.mem_valid[SLOT_MEM_NEXT_HOP] = next_hop_valid;
    vif.mem_write[SLOT_MEM_NEXT_HOP] = next_hop_write;
    vif.mem_addr[SLOT_MEM_NEXT_HOP] = SLOT_ADDR_W'(next_hop_addr);
    vif.mem_wdata[SLOT_MEM_NEXT_HOP] = SLOT_DATA_W'(next_hop_wdata);
    vif.mem_wmask[SLOT_MEM_NEXT_HOP] = SLOT_WORDS'(next_hop_wmask);
    vif.mem_poison[SLOT_MEM_NEXT_HOP] = SLOT_WORDS'(next_hop_poison);
  end

  // payload rams of the lanes, to inject errors through their simulation arrays
  class kl_slot_scheduler_backdoor extends kl_sched_backdoor;
    virtual function void flip_bits(int unsigned lane, int unsigned line, int unsigned position,
                                    int unsigned count);
      for (int unsigned b = 0; b < count; b++) begin
        case (lane)
          0: u_dut.g_fence_lane[0].u_lane.u_payload_ram.mem_r[line][position+b] ^= 1'b1;
          1: u_dut.g_fence_lane[1].u_lane.u_payload_ram.mem_r[line][position+b] ^= 1'b1;
          2: u_dut.g_run_lane[0].u_lane.u_payload_ram.mem_r[line][position+b] ^= 1'b1;
          3: u_dut.g_run_lane[1].u_lane.u_payload_ram.mem_r[line][position+b] ^= 1'b1;
          default: u_dut.u_wide_lane.u_payload_ram.mem_r[line][position+b] ^= 1'b1;
        endcase
      end
    endfunction
  endclass

  initial begin
    kl_slot_scheduler_backdoor backdoor;
    kl_sched_test test;
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    // the design's own assertions can be turned off to see what the testbench alone catches
    if ($test$plusargs("no_assert")) $assertoff;
    $display("slot scheduler, seed %0d", seed);
    void'($urandom(seed));
    backdoor = new;
    test = new(vif, backdoor);
    test.run(cycles);
    $finish(0);
  end

endmodule
