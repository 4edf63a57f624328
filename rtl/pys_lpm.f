+incdir+.
pys_lpm_pkg.sv
pys_lpm_reg_pkg.sv
pys_lpm_upd_pkg.sv
pys_lpm_walk_pkg.sv
pys_lpm_ram_sp.sv
pys_lpm_fifo.sv
pys_lpm_node_bank.sv
pys_lpm_root_table.sv
pys_lpm_result_mem.sv
pys_lpm_upd_arb.sv
pys_lpm_copy.sv
pys_lpm_intake.sv
pys_lpm_walk_stage.sv
pys_lpm_result_stage.sv
pys_lpm_lookup_pipe.sv
pys_lpm_alloc_place.sv
pys_lpm_alloc_head_bits.sv
pys_lpm_alloc_ready.sv
pys_lpm_alloc_range.sv
pys_lpm_alloc_port.sv
pys_lpm_alloc_counts.sv
pys_lpm_alloc_resv.sv
pys_lpm_alloc_links.sv
pys_lpm_alloc_seq.sv
pys_lpm_alloc_front.sv
pys_lpm_reclaim.sv
pys_lpm_alloc.sv
pys_lpm_cmd_in.sv
pys_lpm_cpl_out.sv
pys_lpm_upd_node_info.sv
pys_lpm_upd_node_edit.sv
pys_lpm_upd_list_conv.sv
pys_lpm_upd_split.sv
pys_lpm_upd_collapse.sv
pys_lpm_upd_walk.sv
pys_lpm_upd_shrink.sv
pys_lpm_upd_move.sv
pys_lpm_upd_kind.sv
pys_lpm_upd_plan.sv
pys_lpm_upd_path.sv
pys_lpm_upd_build.sv
pys_lpm_upd_steps.sv
pys_lpm_upd_apply.sv
pys_lpm_upd_access.sv
pys_lpm_upd_finish.sv
pys_lpm_upd_restore.sv
pys_lpm_upd_blocks.sv
pys_lpm_upd_control.sv
pys_lpm_upd_engine.sv
pys_lpm_regs_counter.sv
pys_lpm_regs.sv
pys_lpm_top.sv
