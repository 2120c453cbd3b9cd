interface kl_change_engine_if
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
(
    input logic clk
);
  logic rst_n;

  logic [CONTEXTS-1:0] context_busy;
  logic change_valid;
  logic change_ready;
  logic [CONTEXT_W-1:0] change_context;
  change_t change;
  logic done_valid;
  logic done_ready;
  logic [CONTEXT_W-1:0] done_context;
  status_e done_status;

  logic edit_valid;
  logic edit_ready;
  root_edit_t edit;
  logic edit_done;
  logic [CONTEXT_W-1:0] edit_context;
  status_e edit_status;
  logic chain_valid;
  logic chain_ready;
  chain_entry_t chain;

  logic [CONTEXTS-1:0] record_valid;
  logic [CONTEXTS-1:0] record_ready;
  record_op_e [CONTEXTS-1:0] record_op;
  logic [CONTEXTS-1:0][RECORD_W-1:0] record_number;
  logic [CONTEXTS-1:0] record_new;
  logic [CONTEXTS-1:0][RECORD_SLOT_W-1:0] record_slot;
  logic [CONTEXTS-1:0][BEAT_W-1:0] record_beat;
  logic [CONTEXTS-1:0][BEAT_W-1:0] record_last;
  logic [CONTEXTS-1:0][BEAT_DATA_W-1:0] record_data;
  logic [CONTEXTS-1:0][BEAT_WORDS-1:0] record_strobe;
  logic [CONTEXTS-1:0] record_rsp_valid;
  record_status_e record_rsp_status;
  logic [RECORD_SLOT_W-1:0] record_rsp_slot;
  logic [BEAT_W-1:0] record_rsp_beat;
  logic [BEAT_DATA_W-1:0] record_rsp_data;
  logic record_rsp_last;

  logic node_valid;
  logic node_ready;
  slot_request_t node_req;
  logic ancestor_valid;
  logic ancestor_ready;
  slot_request_t ancestor_req;
  logic ancestor_rsp_valid;
  slot_response_t ancestor_rsp;

  logic reserve_valid;
  logic reserve_ready;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] reserve_count;
  logic reserve_check;
  logic reserve_granted;
  logic reserve_wait;
  logic reserve_capacity;
  logic return_valid;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] return_count;
  logic [NUM_CLASSES-1:0] unit_valid;
  logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit;
  logic [NUM_CLASSES-1:0] alloc;
  logic free_valid;
  logic free_ready;
  logic [CLASS_W-1:0] free_class;
  logic [UNIT_W-1:0] free_unit;
  logic free_deferred;

  ecc_event_t ecc;
  logic [kl_change_pkg::LEAK_COUNT_W-1:0] unit_leaks;

  // context of the reservation on the allocator port, from inside the engine
  logic [CONTEXT_W-1:0] reserve_context;
endinterface
