rtl/sal_pkg.sv
-f rtl/sal_common.f
rtl/sal_tracker_pkg.sv
rtl/sal_ingress.sv
rtl/sal_tracker_alloc.sv
rtl/sal_tracker_place.sv
rtl/sal_tracker_pick.sv
rtl/sal_tracker_sched.sv
rtl/sal_tracker_issue.sv
rtl/sal_tracker_ack.sv
rtl/sal_tracker_buffer.sv
rtl/sal_tracker_error.sv
rtl/sal_tracker_collate.sv
rtl/sal_tracker_reply.sv
rtl/sal_tracker_entry.sv
rtl/sal_tracker_slot.sv
rtl/sal_tracker_array.sv
rtl/sal_tracker_table.sv
rtl/sal_snoop_filter_bank.sv
rtl/sal_snoop_filter.sv
rtl/sal_snoop_engine.sv
rtl/sal_data_slot_arbiter.sv
rtl/sal_data_r_stream.sv
rtl/sal_data_buffer.sv
rtl/sal_mem_queue.sv
rtl/sal_mem_port.sv
rtl/sal_mbd_dvm.sv
rtl/sal_mbd.sv
rtl/sal_regs.sv
rtl/sal_home_node.sv
