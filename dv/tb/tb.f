dv/tb/tb_probe_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_bus_pkg.sv
dv/tb/tb_lib_pkg.sv
dv/tb/tb_env_pkg.sv
dv/tb/tb_timing_pkg.sv
dv/tb/tb_sliding_pkg.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_aggregator.sv
dv/tb/tb_sequencer.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_latency_meter.sv
dv/tb/tb_throughput_meter.sv
dv/tb/tb_watchdog.sv
dv/tb/tb_port_sva.sv
dv/tb/tb_vector_player.sv
dv/tb/tb_stall_driver.sv
dv/tb/tb_tests_flow.sv
dv/tb/tb_tests_control.sv
dv/tb/tb_tests_ports.sv
dv/tb/tb_tests_timing.sv
dv/tb/tb_tests_sliding.sv
dv/tb/tb_tests_osd.sv
dv/tb/tb_tests_erasure.sv
dv/tb/tb_tests_erasure_more.sv
dv/tb/tb_tests_cover.sv
dv/tb/tb_tests_gaps.sv
dv/tb/tb_tests_dem.sv
dv/tb/tb_tests_dem_events.sv
dv/tb/tb_top.sv
