# layouts of the 1K-line build for make pnr: a unit of kl_lpm, or a part of one at the parameters
# it has there; KL_PNR_BOXES_<layout> lists the instances that the layout keeps as black boxes,
# each as instance path=part layout

KL_PNR_ROOT_SIZES = ROOT_FENCE_LINES 1024 ROOT_RUN_LINES 1024
KL_PNR_STAGE_SIZES = STAGE_FENCE_LINES '{8{1024}} STAGE_RUN_LINES '{8{1024}} \
  STAGE_LEAF_LINES '{128,128,256,128,128,128,128,128}

# lookup side
KL_PNR_front_end = kl_front_end INIT_DEPTH 65536
KL_PNR_completion_buffer = kl_completion_buffer
KL_PNR_epoch_tracker = kl_epoch_tracker
KL_PNR_walk1 = kl_walk_stage STAGE 1 FENCE_LINES 1024 RUN_LINES 1024 LEAF_LINES 128
KL_PNR_walk2 = kl_walk_stage STAGE 2 FENCE_LINES 1024 RUN_LINES 1024 LEAF_LINES 128
KL_PNR_walk3 = kl_walk_stage STAGE 3 FENCE_LINES 1024 RUN_LINES 1024 LEAF_LINES 256
KL_PNR_walk4 = kl_walk_stage STAGE 4 FENCE_LINES 1024 RUN_LINES 1024 LEAF_LINES 128
KL_PNR_walk5 = kl_walk_stage STAGE 5 FENCE_LINES 1024 RUN_LINES 1024 LEAF_LINES 128
KL_PNR_walk6 = kl_walk_stage STAGE 6 FENCE_LINES 1024 RUN_LINES 1024 LEAF_LINES 128
KL_PNR_walk7 = kl_walk_stage STAGE 7 FENCE_LINES 1024 RUN_LINES 1024 LEAF_LINES 128
KL_PNR_walk8 = kl_walk_stage STAGE 8 FENCE_LINES 1024 RUN_LINES 1024 LEAF_LINES 128
KL_PNR_result_stage = kl_result_stage

# the root stage without its direct roots and root line memories
KL_PNR_root_stage = kl_root_stage $(KL_PNR_ROOT_SIZES)
KL_PNR_BOXES_root_stage = g_direct[0].u_direct_ram=root_direct_ram \
  g_direct[1].u_direct_ram=root_direct_ram g_direct[2].u_direct_ram=root_direct_ram \
  g_direct[3].u_direct_ram=root_direct_ram u_root_fence_ram=root_line_ram \
  u_root_run_ram=root_line_ram
KL_PNR_root_direct_ram = kl_ram DEPTH 65536 WORDS 1 WORD_W 48
KL_PNR_root_line_ram = kl_ram DEPTH 1024 WORDS 4 WORD_W 320

# the CSR unit without its command and completion FIFOs
KL_PNR_csr = kl_csr NUM_ECC_SOURCES 43
KL_PNR_BOXES_csr = u_command_fifo=command_fifo u_completion_fifo=completion_fifo
KL_PNR_csr_b = kl_csr NUM_ECC_SOURCES 48 BUILD_B 1
KL_PNR_BOXES_csr_b = $(KL_PNR_BOXES_csr)
KL_PNR_command_fifo = kl_command_fifo DEPTH 64
KL_PNR_completion_fifo = kl_completion_fifo DEPTH 64

# update side
KL_PNR_result_writer = kl_result_writer
KL_PNR_slot_port_mux = kl_slot_port_mux REQUESTERS 2
KL_PNR_alloc_mux = kl_alloc_mux
KL_PNR_scrubber = kl_scrubber $(KL_PNR_ROOT_SIZES) $(KL_PNR_STAGE_SIZES)

KL_PNR_cmd_dispatch = kl_cmd_dispatch
KL_PNR_BOXES_cmd_dispatch = u_check=cmd_check u_waiting=cmd_waiting u_locks=cmd_locks \
  u_aside=cmd_aside
KL_PNR_cmd_dispatch_b = kl_cmd_dispatch BUILD_B 1
KL_PNR_BOXES_cmd_dispatch_b = u_check=cmd_check_b u_waiting=cmd_waiting u_locks=cmd_locks \
  u_aside=cmd_aside
KL_PNR_cmd_check = kl_cmd_check
KL_PNR_cmd_check_b = kl_cmd_check BUILD_B 1
KL_PNR_cmd_waiting = kl_cmd_waiting
KL_PNR_cmd_locks = kl_node_locks ROWS 24 ROW_W 5 KEY_W 28
KL_PNR_cmd_aside = kl_cmd_aside

# the change engine without its contexts and cluster builder
KL_PNR_change_engine = kl_change_engine $(KL_PNR_STAGE_SIZES)
KL_PNR_BOXES_change_engine = $(foreach index,0 1 2 3 4 5 6 7,\
  g_context[$(index)].u_context=change_context$(index)) u_builder=cluster_builder
KL_PNR_CONTEXT = kl_change_context STAGE_LEAF_LINES '{128,128,256,128,128,128,128,128}
KL_PNR_change_context0 = $(KL_PNR_CONTEXT) INDEX 0
KL_PNR_change_context1 = $(KL_PNR_CONTEXT) INDEX 1
KL_PNR_change_context2 = $(KL_PNR_CONTEXT) INDEX 2
KL_PNR_change_context3 = $(KL_PNR_CONTEXT) INDEX 3
KL_PNR_change_context4 = $(KL_PNR_CONTEXT) INDEX 4
KL_PNR_change_context5 = $(KL_PNR_CONTEXT) INDEX 5
KL_PNR_change_context6 = $(KL_PNR_CONTEXT) INDEX 6
KL_PNR_change_context7 = $(KL_PNR_CONTEXT) INDEX 7
KL_PNR_cluster_builder = kl_cluster_builder

# the root publisher without its builder and copy unit, the builder without its list memories
KL_PNR_root_publisher = kl_root_publisher $(KL_PNR_ROOT_SIZES)
KL_PNR_BOXES_root_publisher = u_builder=root_builder u_copy=root_copy
KL_PNR_root_builder = kl_root_builder
KL_PNR_BOXES_root_builder = g_bank[0].u_list_ram=root_list_ram g_bank[1].u_list_ram=root_list_ram
KL_PNR_root_list_ram = kl_ram DEPTH 32 WORDS 16 WORD_W 80
KL_PNR_root_copy = kl_root_copy

# the record agent without its record cache memory and slots
KL_PNR_record_agent = kl_record_agent NUM_CLIENTS 9 RECORD_W 20
KL_PNR_BOXES_record_agent = u_cache_ram=record_cache_ram u_slots=record_slots
KL_PNR_record_cache_ram = kl_ram DEPTH 8192 WORDS 4 WORD_W 32
KL_PNR_record_slots = kl_record_slots RECORD_W 20 IDLE_CYCLES 16 CLEAN_RESERVE 4

# the write-slot scheduler without its lanes; the lane parameters are the ones that
# kl_slot_scheduler derives, and make pnr-check-units compares them
KL_PNR_slot_scheduler = kl_slot_scheduler $(KL_PNR_ROOT_SIZES) $(KL_PNR_STAGE_SIZES)
KL_PNR_BOXES_slot_scheduler = g_fence_lane[0].u_lane=fence_lane0 g_fence_lane[1].u_lane=fence_lane1 \
  g_run_lane[0].u_lane=run_lane0 g_run_lane[1].u_lane=run_lane1 u_wide_lane=wide_lane
KL_PNR_LANE = kl_slot_lane DEPTH 4 GROUP_W 3
KL_PNR_fence_lane0 = $(KL_PNR_LANE) MEMBERS 8 WORDS 4 WORD_W 128 MASK_W 4 LINE_ADDR_W 17 \
  MEMORY_NUMBER 29 MEMBER_SLOT 1086860966 ERROR_MAP 128'h62316231623162318421842184218421
KL_PNR_fence_lane1 = $(KL_PNR_LANE) MEMBERS 8 WORDS 4 WORD_W 128 MASK_W 4 LINE_ADDR_W 17 \
  MEMORY_NUMBER 30 MEMBER_SLOT 1086860966 ERROR_MAP 128'h62316231623162318421842184218421
KL_PNR_run_lane0 = $(KL_PNR_LANE) MEMBERS 4 WORDS 4 WORD_W 128 MASK_W 4 LINE_ADDR_W 17 \
  MEMORY_NUMBER 31 MEMBER_SLOT 16'd16584 ERROR_MAP 64'h8421842184218421
KL_PNR_run_lane1 = $(KL_PNR_LANE) MEMBERS 5 WORDS 4 WORD_W 128 MASK_W 4 LINE_ADDR_W 18 \
  MEMORY_NUMBER 32 MEMBER_SLOT 20'd147656 ERROR_MAP 80'h84218421842184218421
KL_PNR_wide_lane = $(KL_PNR_LANE) MEMBERS 5 WORDS 24 WORD_W 64 MASK_W 72 LINE_ADDR_W 16 \
  MEMORY_NUMBER 33 MEMBER_SLOT 20'd165440 ERROR_MAP $(KL_PNR_WIDE_ERROR_MAP)

# the node allocator without its pools and free lists
KL_PNR_node_alloc = kl_node_alloc $(KL_PNR_ROOT_SIZES) $(KL_PNR_STAGE_SIZES) \
  RECORD_UNITS 649216 STAGE_RESERVE '{68,68,68,68,68,68,34,34} STAGE_LEAF_RESERVE '{8{16}} \
  STAGE_FENCE_RESERVE '{2,2,2,2,2,2,1,1} ROOT_RESERVE 102 ROOT_FENCE_RESERVE 3 UNIT_W 20 RESERVE_W 6
KL_PNR_BOXES_node_alloc = $(foreach stage,0 1 3 4 5,g_stage[$(stage)].u_pool=stage_pool) \
  g_stage[2].u_pool=stage3_pool g_stage[6].u_pool=stage7_pool g_stage[7].u_pool=stage7_pool \
  $(foreach stage,0 1 2 3 4 5,g_stage[$(stage)].u_fence=fence_list) \
  g_stage[6].u_fence=fence_list7 g_stage[7].u_fence=fence_list7 u_root_pool=root_pool \
  g_list[0].u_free_list=root_fence_list g_list[1].u_free_list=record_list
KL_PNR_POOL = kl_pool LINES 1024 RESERVE_W 6 DEFERRED_DEPTH 1024
KL_PNR_stage_pool = $(KL_PNR_POOL) LEAF_LINES 128 KINDS 4 RESERVE 68 LEAF_RESERVE 16
KL_PNR_stage3_pool = $(KL_PNR_POOL) LEAF_LINES 256 KINDS 4 RESERVE 68 LEAF_RESERVE 16
KL_PNR_stage7_pool = $(KL_PNR_POOL) LEAF_LINES 128 KINDS 4 RESERVE 34 LEAF_RESERVE 16
KL_PNR_root_pool = $(KL_PNR_POOL) LEAF_LINES 0 KINDS 3 RESERVE 102 LEAF_RESERVE 0
KL_PNR_fence_list = kl_free_list CAPACITY 1024 COUNT_W 11 RESERVE_W 6 RESERVE 2
KL_PNR_fence_list7 = kl_free_list CAPACITY 1024 COUNT_W 11 RESERVE_W 6 RESERVE 1
KL_PNR_root_fence_list = kl_free_list CAPACITY 1024 COUNT_W 11 RESERVE_W 6 RESERVE 3
KL_PNR_record_list = kl_free_list CAPACITY 649216 COUNT_W 20 RESERVE_W 6 RESERVE 0

# build b
KL_PNR_host_generation = kl_host_generation ENTRIES 4 GENERATION_BITS 18
KL_PNR_host_table = kl_host_table LINES 8192 GENERATION_BITS 18 QUERIES 4
KL_PNR_BOXES_host_table = $(foreach way,0 1 2 3,g_way[$(way)].u_way_ram=host_way_ram)
KL_PNR_host_way_ram = kl_ram DEPTH 8192 WORDS 2 WORD_W 99

# every layout; make pnr runs them in this order
PNR_LAYOUTS := front_end completion_buffer epoch_tracker walk1 walk2 walk3 walk4 walk5 walk6 \
  walk7 walk8 result_stage root_stage root_direct_ram root_line_ram csr command_fifo completion_fifo result_writer \
  slot_port_mux alloc_mux scrubber cmd_dispatch cmd_check cmd_waiting cmd_locks cmd_aside \
  change_engine $(foreach index,0 1 2 3 4 5 6 7,change_context$(index)) cluster_builder \
  root_publisher root_builder root_list_ram root_copy record_agent record_cache_ram record_slots \
  slot_scheduler fence_lane0 fence_lane1 run_lane0 run_lane1 wide_lane node_alloc stage_pool \
  stage3_pool stage7_pool root_pool fence_list fence_list7 root_fence_list record_list \
  host_generation host_table host_way_ram csr_b cmd_dispatch_b cmd_check_b

# the wide lane's error map as kl_slot_scheduler derives it, one literal split over lines
KL_PNR_NOTHING :=
KL_PNR_SPACE := $(KL_PNR_NOTHING) $(KL_PNR_NOTHING)
KL_PNR_WIDE_ERROR_MAP = $(subst $(KL_PNR_SPACE),,8640'hf8000007c000003e000001f00000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000010000800000400000200000100000080000040000020000018000008000008000008 \
  0000040000040000040000040000020000020000020000020000010000010000010000010000008000008000 \
  0080000080000040000040000040000040000020000020000020000020000010000010000010000010000008 \
  0000080000080000080000040000040000040000040000020000020000020000020000010000010000010000 \
  0100000080000080000080000080000040000040000040000040000020000020000020000020000010000010 \
  0000100000100000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000f8000007c000003e00 \
  0001f00000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000 \
  0000000000000000000000000000000000000000000000000000000000000000000000000000000000001)
