interface kl_result_writer_if (
    input logic clk
);
  import kl_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;

  logic rst_n;
  logic result_valid;
  logic result_ready;
  result_command_t result;
  logic result_done;
  status_e result_status;
  logic slot_valid;
  logic slot_ready;
  slot_request_t slot_req;
  logic slot_rsp_valid;
  slot_response_t slot_rsp;

endinterface
