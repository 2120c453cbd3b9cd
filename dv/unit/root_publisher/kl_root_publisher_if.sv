interface kl_root_publisher_if (
    input logic clk
);
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;

  logic rst_n;

  // edits and control
  logic edit_valid;
  logic edit_ready;
  root_edit_t edit;
  logic edit_done;
  logic [CONTEXT_W-1:0] edit_context;
  status_e edit_status;
  logic chain_valid;
  logic chain_ready;
  chain_entry_t chain;
  logic control_valid;
  logic control_ready;
  control_t control;
  logic control_done;
  logic [VRF_W-1:0] control_vrf;
  status_e control_status;
  logic idle;
  logic drain_open;

  // record agent client
  logic record_valid;
  logic record_ready;
  record_op_e record_op;
  logic [RECORD_W-1:0] record_number;
  logic record_new;
  logic [RECORD_SLOT_W-1:0] record_slot;
  logic [BEAT_W-1:0] record_beat;
  logic [BEAT_W-1:0] record_last;
  logic [BEAT_DATA_W-1:0] record_data;
  logic [BEAT_WORDS-1:0] record_strobe;
  logic record_rsp_valid;
  record_status_e record_rsp_status;
  logic [RECORD_SLOT_W-1:0] record_rsp_slot;
  logic [BEAT_W-1:0] record_rsp_beat;
  logic [BEAT_DATA_W-1:0] record_rsp_data;
  logic record_rsp_last;

  // write-slot scheduler
  logic node_valid;
  logic node_ready;
  slot_request_t node_req;
  logic drain_valid;
  logic drain_ready;
  slot_request_t drain_req;
  logic drain_rsp_valid;
  slot_response_t drain_rsp;
  logic flip_req_valid;
  logic flip_req_ready;
  logic [VRF_W-1:0] flip_req_vrf;
  logic flip_valid;
  logic [VRF_W-1:0] flip_vrf;
  epoch_t epoch;
  logic drain_epoch_valid;
  epoch_t drain_epoch;

  // allocator
  logic reserve_valid;
  logic reserve_ready;
  logic reserve_check;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] reserve_count;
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

  // contexts holding a change whose records may lag
  logic [CONTEXTS-1:0] context_held;

endinterface
