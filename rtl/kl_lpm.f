rtl/kl_pkg.sv
rtl/kl_record_pkg.sv
rtl/kl_slot_pkg.sv
rtl/kl_update_pkg.sv
rtl/kl_change_pkg.sv
rtl/kl_host_pkg.sv
rtl/kl_root_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_recirculation.sv
rtl/kl_front_end.sv
rtl/kl_completion_buffer.sv
rtl/kl_epoch_tracker.sv
rtl/kl_root_combine.sv
rtl/kl_root_stage.sv
rtl/kl_walk_select.sv
rtl/kl_walk_stage.sv
rtl/kl_result_stage.sv
rtl/kl_host_update.sv
rtl/kl_host_rewrite.sv
rtl/kl_host_generation.sv
rtl/kl_host_table.sv
rtl/kl_axil_slave.sv
rtl/kl_command_fifo.sv
rtl/kl_completion_fifo.sv
rtl/kl_csr.sv
rtl/kl_cmd_check.sv
rtl/kl_node_locks.sv
rtl/kl_cmd_waiting.sv
rtl/kl_cmd_aside.sv
rtl/kl_cmd_dispatch.sv
rtl/kl_result_writer.sv
rtl/kl_line_queue.sv
rtl/kl_cluster_copy.sv
rtl/kl_cluster_expand.sv
rtl/kl_cluster_layout.sv
rtl/kl_cluster_builder.sv
rtl/kl_change_arbiter.sv
rtl/kl_change_unit_list.sv
rtl/kl_change_record_job.sv
rtl/kl_change_level_rebuild.sv
rtl/kl_change_level_sequence.sv
rtl/kl_change_level.sv
rtl/kl_change_walk.sv
rtl/kl_change_publish.sv
rtl/kl_change_lists.sv
rtl/kl_change_control.sv
rtl/kl_change_context.sv
rtl/kl_change_engine.sv
rtl/kl_root_edit.sv
rtl/kl_root_builder.sv
rtl/kl_root_chain.sv
rtl/kl_root_drain.sv
rtl/kl_root_rebuild.sv
rtl/kl_root_list_port.sv
rtl/kl_root_copy.sv
rtl/kl_root_retire.sv
rtl/kl_root_lines.sv
rtl/kl_root_sequencer.sv
rtl/kl_root_waiters.sv
rtl/kl_root_publisher.sv
rtl/kl_record_reader.sv
rtl/kl_record_writer.sv
rtl/kl_record_clients.sv
rtl/kl_record_slots.sv
rtl/kl_record_execute.sv
rtl/kl_record_agent.sv
rtl/kl_slot_lane.sv
rtl/kl_slot_flip_order.sv
rtl/kl_slot_scheduler.sv
rtl/kl_slot_port_mux.sv
rtl/kl_scrubber.sv
rtl/kl_free_list.sv
rtl/kl_alloc_mux.sv
rtl/kl_pool_pkg.sv
rtl/kl_pool_search.sv
rtl/kl_pool.sv
rtl/kl_node_alloc.sv
rtl/kl_lpm.sv
