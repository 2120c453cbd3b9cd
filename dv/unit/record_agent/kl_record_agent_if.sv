interface kl_record_agent_if
  import kl_pkg::*;
  import kl_record_pkg::*;
#(
    parameter int unsigned CLIENTS  = 9,
    parameter int unsigned RECORD_W = 20
) ();

  logic rst_n;
  logic [HOST_ADDR_W-1:0] record_base;

  // clients
  logic [CLIENTS-1:0] request_valid;
  logic [CLIENTS-1:0] request_ready;
  record_op_e [CLIENTS-1:0] request_op;
  logic [CLIENTS-1:0][RECORD_W-1:0] request_record;
  logic [CLIENTS-1:0] request_new;
  logic [CLIENTS-1:0][RECORD_SLOT_W-1:0] request_slot;
  logic [CLIENTS-1:0][BEAT_W-1:0] request_beat;
  logic [CLIENTS-1:0][BEAT_W-1:0] request_last;
  logic [CLIENTS-1:0][BEAT_DATA_W-1:0] request_data;
  logic [CLIENTS-1:0][BEAT_WORDS-1:0] request_strobe;
  logic [CLIENTS-1:0] response_valid;
  record_status_e response_status;
  logic [RECORD_SLOT_W-1:0] response_slot;
  logic [BEAT_W-1:0] response_beat;
  logic [BEAT_DATA_W-1:0] response_data;
  logic response_last;

  // status
  logic fatal_host_memory;
  logic fatal_record;
  logic host_error;
  ecc_event_t ecc;

  // host memory
  logic arvalid;
  logic arready;
  logic [HOST_ID_W-1:0] arid;
  logic [HOST_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arlock;
  logic rvalid;
  logic rready;
  logic [HOST_ID_W-1:0] rid;
  logic [BEAT_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic awvalid;
  logic awready;
  logic [HOST_ID_W-1:0] awid;
  logic [HOST_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awlock;
  logic wvalid;
  logic wready;
  logic [BEAT_DATA_W-1:0] wdata;
  logic [BEAT_STROBE_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [HOST_ID_W-1:0] bid;
  logic [1:0] bresp;

endinterface
