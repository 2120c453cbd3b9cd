# unit testbenches: name, top module, file list, extra verilator arguments
define unit_tb
UNIT_BINS += $(BUILD)/unit/$(1)/V$(2)
$(BUILD)/unit/$(1)/V$(2): $(RTL) $(shell cat $(3)) $(3)
	@mkdir -p $$(@D)
	$(VERILATOR) $(SIM_FLAGS) --top-module $(2) --Mdir $$(@D) -o V$(2) $(4) -f $(3) \
	  >$$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef

UNIT_BINS :=
$(eval $(call unit_tb,front,kl_front_smoke_tb,dv/unit/front/kl_front_smoke.f,))
$(eval $(call unit_tb,csr,tb_kl_csr,dv/unit/csr/tb_kl_csr.f,--timescale 1ns/1ps))
$(eval $(call unit_tb,ram,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,))
$(eval $(call unit_tb,ram_nibble,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=100 -GWORDS=5 -GWORD_W=4 -GEXPECT_MACRO=-1))
# one shape per macro the wrapper can pick, with several banks and columns where the choice allows
$(eval $(call unit_tb,ram_2048x39,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=3000 -GWORDS=1 -GWORD_W=64 -GEXPECT_MACRO=0))
$(eval $(call unit_tb,ram_256x256,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=397 -GWORDS=2 -GWORD_W=200 -GEXPECT_MACRO=1))
$(eval $(call unit_tb,ram_256x128,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=397 -GWORDS=2 -GWORD_W=100 -GEXPECT_MACRO=2))
$(eval $(call unit_tb,ram_256x64,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=397 -GWORDS=2 -GWORD_W=40 -GEXPECT_MACRO=3))
$(eval $(call unit_tb,ram_256x32,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=600 -GWORDS=1 -GWORD_W=64 -GEXPECT_MACRO=4))
$(eval $(call unit_tb,ram_128x64,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=286 -GWORDS=1 -GWORD_W=100 -GEXPECT_MACRO=5))
$(eval $(call unit_tb,ram_512x8,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=600 -GWORDS=1 -GWORD_W=8 -GEXPECT_MACRO=6))
$(eval $(call unit_tb,ram_64x28,kl_ram_tb,dv/unit/ram/kl_ram_tb.f,-GDEPTH=300 -GWORDS=1 -GWORD_W=64 -GEXPECT_MACRO=7))
$(eval $(call unit_tb,record_agent,kl_record_agent_tb,dv/unit/record_agent/kl_record_agent_tb.f,))
$(eval $(call unit_tb,root_builder,kl_root_builder_tb,dv/unit/root_builder/kl_root_builder_tb.f,))
$(eval $(call unit_tb,sched,kl_slot_scheduler_tb,dv/unit/slot_scheduler/kl_slot_scheduler_tb.f,))
$(eval $(call unit_tb,node_alloc,kl_node_alloc_tb,dv/unit/node_alloc/kl_node_alloc_tb.f,))
$(eval $(call unit_tb,pool,kl_pool_tb,dv/unit/pool/kl_pool_tb.f,))
$(eval $(call unit_tb,cluster_builder,kl_cluster_builder_tb,dv/unit/cluster_builder/kl_cluster_builder_tb.f,))
$(eval $(call unit_tb,root,kl_root_stage_tb,dv/unit/root/kl_root_stage_tb.f,))
$(eval $(call unit_tb,walk1,kl_walk_stage_tb,dv/unit/walk_stage/kl_walk_stage_tb.f,-GSTAGE=1))
$(eval $(call unit_tb,result,kl_result_stage_tb,dv/unit/result/kl_result_stage_tb.f,))
$(eval $(call unit_tb,walk2,kl_walk_stage_tb,dv/unit/walk_stage/kl_walk_stage_tb.f,-GSTAGE=2))
$(eval $(call unit_tb,cmd_dispatch,kl_cmd_dispatch_tb,dv/unit/cmd_dispatch/kl_cmd_dispatch_tb.f,))
$(eval $(call unit_tb,result_writer,kl_result_writer_tb,dv/unit/result_writer/kl_result_writer_tb.f,))
$(eval $(call unit_tb,root_publisher,kl_root_publisher_tb,dv/unit/root_publisher/kl_root_publisher_tb.f,--timescale 1ns/1ps))
$(eval $(call unit_tb,change_engine,kl_change_engine_tb,dv/unit/change_engine/kl_change_engine_tb.f,--timescale 1ns/1ps))
$(eval $(call unit_tb,scrubber,kl_scrubber_tb,dv/unit/scrubber/kl_scrubber_tb.f,))
$(eval $(call unit_tb,host_table,kl_host_table_tb,dv/unit/host_table/kl_host_table_tb.f,))
$(eval $(call unit_tb,host_table_wrap,kl_host_table_tb,dv/unit/host_table/kl_host_table_tb.f,-GGENERATION_BITS=4))

# top-level testbench: one build, one run per line of dv/tests/top.list (name seed [known])
TOP_BIN := $(BUILD)/top/Vkl_tb_top
$(TOP_BIN): $(RTL) $(wildcard dv/tb/*) dv/tb/tb.f
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) --top-module kl_tb_top --Mdir $(@D) -o Vkl_tb_top -f dv/tb/tb.f \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# the same testbench on build B, with a small host-route table and 4-bit generations
TOP_B_BIN := $(BUILD)/top_b/Vkl_tb_top
$(TOP_B_BIN): $(RTL) $(wildcard dv/tb/*) dv/tb/tb.f
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) --top-module kl_tb_top --Mdir $(@D) -o Vkl_tb_top -GBUILD_B=1 \
	  -f dv/tb/tb.f >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(BUILD)/test/top_b.list: dv/tests/top_b.list
	@mkdir -p $(@D)
	awk '!/^[[:space:]]*(#|$$)/ { known = ($$3 == "known" || $$3 == "long") ? $$3 : "-"; \
	  printf "top_b_%s_%s %s $(TOP_B_BIN) +TEST=%s +SEED=%s +verilator+rand+reset+2 +verilator+seed+%s\n", \
	  $$1, $$2, known, $$1, $$2, $$2 }' $< >$@

$(BUILD)/test/%.list: dv/tests/%.list
	@mkdir -p $(@D)
	awk '!/^[[:space:]]*(#|$$)/ { known = ($$3 == "known" || $$3 == "long") ? $$3 : "-"; \
	  printf "top_%s_%s %s $(TOP_BIN) +TEST=%s +SEED=%s +verilator+rand+reset+2 +verilator+seed+%s\n", \
	  $$1, $$2, known, $$1, $$2, $$2 }' $< >$@

TEST_LISTS := dv/tests/unit.list $(BUILD)/test/top.list $(BUILD)/test/top_b.list

.PHONY: test test-bins
test-bins: $(UNIT_BINS) $(TOP_BIN) $(TOP_B_BIN)

test: test-bins $(BUILD)/test/top.list $(BUILD)/test/top_b.list
	@mkdir -p $(BUILD)/test
	@cat $(TEST_LISTS) >$(BUILD)/test/all.list
	JOBS=$(JOBS) LOGDIR=$(BUILD)/test/logs scripts/run_tests.sh $(BUILD)/test/all.list
