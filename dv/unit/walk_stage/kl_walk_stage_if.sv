interface kl_walk_stage_if (
    input logic clk
);
  import kl_pkg::*;

  localparam int unsigned QUARTERS = 4;

  logic rst_n;
  logic [SLOT_W-1:0] slot;
  logic init_active;
  logic [INIT_INDEX_W-1:0] init_index;
  walk_token_t token_in;
  walk_token_t token_out;
  ecc_event_t [2:0] ecc;

  // slot ports, addresses at the widest line number
  logic fence_slot_valid;
  logic fence_slot_write;
  logic [LINE_W-1:0] fence_slot_addr;
  logic [FENCE_LINE_W-1:0] fence_slot_wdata;
  logic [QUARTERS-1:0] fence_slot_wmask;
  logic [QUARTERS-1:0] fence_slot_poison;
  logic fence_slot_rvalid;
  logic [FENCE_LINE_W-1:0] fence_slot_rdata;
  logic [QUARTERS-1:0] fence_slot_rerror;
  logic run_slot_valid;
  logic run_slot_write;
  logic [LINE_W-1:0] run_slot_addr;
  logic [RUN_LINE_W-1:0] run_slot_wdata;
  logic [QUARTERS-1:0] run_slot_wmask;
  logic [QUARTERS-1:0] run_slot_poison;
  logic run_slot_rvalid;
  logic [RUN_LINE_W-1:0] run_slot_rdata;
  logic [QUARTERS-1:0] run_slot_rerror;
  logic leaf_slot_valid;
  logic leaf_slot_write;
  logic [LINE_W-1:0] leaf_slot_addr;
  logic [LEAF_LINE_W-1:0] leaf_slot_wdata;
  logic [QUARTERS-1:0] leaf_slot_wmask;
  logic [QUARTERS-1:0] leaf_slot_poison;
  logic leaf_slot_rvalid;
  logic [LEAF_LINE_W-1:0] leaf_slot_rdata;
  logic [QUARTERS-1:0] leaf_slot_rerror;

  // ram ports as the wrappers see them
  logic fence_ram_en;
  logic fence_ram_we;
  logic [LINE_W-1:0] fence_ram_addr;
  logic run_ram_en;
  logic run_ram_we;
  logic [LINE_W-1:0] run_ram_addr;
  logic leaf_ram_en;
  logic leaf_ram_we;
  logic [LINE_W-1:0] leaf_ram_addr;

endinterface
