interface kl_cmd_dispatch_if (
    input logic clk
);
  import kl_pkg::*;
  import kl_update_pkg::*;

  logic rst_n;

  // command fifo
  logic cmd_valid;
  logic cmd_ready;
  command_t cmd;
  logic cmd_ecc_error;

  // completions
  logic cpl_valid;
  logic cpl_ready;
  completion_t cpl;

  // change contexts
  logic [CONTEXTS-1:0] context_busy;
  logic change_valid;
  logic change_ready;
  logic [CONTEXT_W-1:0] change_context;
  change_t change;
  logic done_valid;
  logic done_ready;
  logic [CONTEXT_W-1:0] done_context;
  status_e done_status;

  // publisher
  logic control_valid;
  logic control_ready;
  control_t control;
  logic control_done;
  logic [VRF_W-1:0] control_vrf;
  status_e control_status;
  logic publisher_idle;

  // result writer
  logic result_valid;
  logic result_ready;
  result_command_t result;
  logic result_done;
  status_e result_status;

  // flips, lookups and the epoch tracker
  logic flip;
  epoch_t epoch;
  logic drain_valid;
  epoch_t drain_epoch;
  logic admit;
  logic release_valid;
  epoch_t release_epoch;

  // deletes set aside
  logic units_deferred;
  logic publisher_draining;
  logic aside_waiting;

  logic fatal;

endinterface
