interface kl_csr_if (
    input logic clk
);
  import kl_pkg::*;

  localparam int unsigned ECC_SOURCES = 5;

  logic rst_n;

  // axi4-lite
  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [11:0] araddr;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // initialization
  logic init_active;
  logic [INIT_INDEX_W-1:0] init_index;
  logic init_done;

  // commands and completions
  logic cmd_valid;
  logic cmd_ready;
  command_t cmd;
  logic cmd_ecc_error;
  logic cpl_valid;
  logic cpl_ready;
  completion_t cpl;

  // status and events
  logic fatal_host_memory;
  logic fatal_free_list;
  logic fatal_record;
  ecc_event_t [ECC_SOURCES-1:0] ecc;
  logic host_error;
  logic flip;
  logic [7:0] unit_leaks;

  // configuration
  logic [7:0] free_select;
  logic [31:0] free_count;
  logic [31:0] deferred_count;
  logic [63:0] record_base;
  logic scrub_enable;

endinterface
