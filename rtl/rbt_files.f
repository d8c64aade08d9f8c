pkg/rbt_pkg.sv
common/rbt_fifo.sv
common/rbt_divider.sv
common/rbt_gcl_pkg.sv
common/rbt_gcl_banks.sv
common/rbt_gcl_calc.sv
common/rbt_gcl_edges.sv
common/rbt_gcl_cycle.sv
common/rbt_gcl_show.sv
common/rbt_gcl_engine.sv
ingress/rbt_ingress_pkg.sv
ingress/rbt_rr_arbiter.sv
ingress/rbt_rx_parser.sv
ingress/rbt_rx_frame.sv
ingress/rbt_stream_hash.sv
ingress/rbt_stream_lookup.sv
ingress/rbt_stream_table.sv
ingress/rbt_ingress_regs.sv
ingress/rbt_ingress.sv
psfp/rbt_psfp_pkg.sv
psfp/rbt_psfp_mul.sv
psfp/rbt_psfp_meter_loop.sv
psfp/rbt_psfp_meter_ctl.sv
psfp/rbt_psfp_meter.sv
psfp/rbt_psfp_count.sv
psfp/rbt_psfp_filter.sv
psfp/rbt_psfp_sgate_pkg.sv
psfp/rbt_psfp_sgate_edge.sv
psfp/rbt_psfp_sgate_time.sv
psfp/rbt_psfp_sgate_pick.sv
psfp/rbt_psfp_sgate_next.sv
psfp/rbt_psfp_sgate.sv
psfp/rbt_psfp_gates.sv
psfp/rbt_psfp_regs.sv
psfp/rbt_psfp.sv
frer/rbt_frer_pkg.sv
frer/rbt_frer_sel.sv
frer/rbt_frer_gen.sv
frer/rbt_frer_timer.sv
frer/rbt_frer_step.sv
frer/rbt_frer_count.sv
frer/rbt_frer_rcv.sv
frer/rbt_frer.sv
buffer/rbt_buf_pkg.sv
buffer/rbt_buf_arb.sv
buffer/rbt_buf_slot_arb.sv
buffer/rbt_buf_data.sv
buffer/rbt_buf_cells.sv
buffer/rbt_buf_wr.sv
buffer/rbt_buf_admit.sv
buffer/rbt_buf_enq.sv
buffer/rbt_buf_queue.sv
buffer/rbt_buf_release.sv
buffer/rbt_buf_rd.sv
buffer/rbt_buf_regs.sv
buffer/rbt_buf_prog.sv
buffer/rbt_buf_look.sv
buffer/rbt_evt_join.sv
buffer/rbt_buffer.sv
sched/rbt_sched_time.sv
sched/rbt_sched_chan.sv
sched/rbt_sched_cbs.sv
sched/rbt_sched_guard.sv
sched/rbt_sched_analyzer.sv
sched/rbt_sched_port.sv
sched/rbt_sched_regs.sv
sched/rbt_sched_sum.sv
sched/rbt_sched.sv
edit/rbt_edit_counter.sv
edit/rbt_edit_chan.sv
edit/rbt_edit.sv
admit/rbt_admit_pkg.sv
admit/rbt_admit_adder.sv
admit/rbt_admit_calc.sv
admit/rbt_admit_regs.sv
admit/rbt_admit_queue.sv
admit/rbt_admit_commit.sv
admit/rbt_admit.sv
regs/rbt_regs.sv
top/rbt_top_join.sv
top/rbt_top.sv
