interface kl_node_alloc_if (
    input logic clk
);
  import kl_pkg::*;
  import kl_node_alloc_tb_pkg::*;

  logic rst_n;

  // epoch tracker
  logic admit;
  logic release_valid;
  epoch_t release_epoch;
  logic flip;
  epoch_t epoch;
  logic drain_valid;
  epoch_t drain_epoch;
  logic advance_request;

  // reservations
  logic ready;
  logic reserve_valid;
  logic reserve_ready;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] reserve_count;
  logic reserve_check;
  logic reserve_granted;
  logic reserve_wait;
  logic reserve_capacity;
  logic return_valid;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] return_count;

  // allocation
  logic [NUM_CLASSES-1:0] unit_valid;
  logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit;
  logic [NUM_CLASSES-1:0] alloc;

  // frees
  logic free_valid;
  logic free_ready;
  logic [CLASS_W-1:0] free_class;
  logic [UNIT_W-1:0] free_unit;
  logic free_deferred;

  // status
  logic [7:0] select;
  logic [31:0] free_count;
  logic [31:0] deferred_count;
  logic corrected;
  logic fatal;

endinterface
