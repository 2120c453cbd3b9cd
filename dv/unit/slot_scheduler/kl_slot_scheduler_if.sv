interface kl_slot_scheduler_if (
    input logic clk
);
  import kl_pkg::*;
  import kl_slot_pkg::*;

  logic rst_n;
  logic [SLOT_W-1:0] slot;
  logic init_active;

  // request ports and responses
  logic [SLOT_PORTS-1:0] req_valid;
  logic [SLOT_PORTS-1:0] req_ready;
  slot_request_t [SLOT_PORTS-1:0] req;
  logic [SLOT_PORTS-1:0] rsp_valid;
  slot_response_t [SLOT_PORTS-1:0] rsp;

  // flips
  logic flip_req_valid;
  logic flip_req_ready;
  logic [VRF_W-1:0] flip_req_vrf;
  logic flip_valid;
  logic [VRF_W-1:0] flip_vrf;

  // memory slot ports, indexed by memory and widened to the largest line
  logic [SLOT_MEMORIES-1:0] mem_valid;
  logic [SLOT_MEMORIES-1:0] mem_write;
  logic [SLOT_MEMORIES-1:0][SLOT_ADDR_W-1:0] mem_addr;
  logic [SLOT_MEMORIES-1:0][SLOT_DATA_W-1:0] mem_wdata;
  logic [SLOT_MEMORIES-1:0][SLOT_WORDS-1:0] mem_wmask;
  logic [SLOT_MEMORIES-1:0][SLOT_WORDS-1:0] mem_poison;
  logic [SLOT_MEMORIES-1:0] mem_rvalid;
  logic [SLOT_MEMORIES-1:0][SLOT_DATA_W-1:0] mem_rdata;
  logic [SLOT_MEMORIES-1:0][SLOT_WORDS-1:0] mem_rerror;
  logic [SLOT_MEMORIES-1:0][SLOT_WORDS-1:0] mem_rcorrected;

  ecc_event_t [SLOT_LANES-1:0] ecc;

endinterface
