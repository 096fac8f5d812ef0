-f rtl/sal_home_node.f
+incdir+dv/tb
dv/tb/sal_tb_if.sv
dv/tb/sal_tb_pkg.sv
dv/tests/sal_bound_pkg.sv
dv/tests/sal_test_pkg.sv
dv/tests/sal_review_test_pkg.sv
dv/tests/sal_progress_dvm_test_pkg.sv
dv/tests/sal_review2_test_pkg.sv
dv/tests/sal_model_test_pkg.sv
dv/tests/sal_error_test_pkg.sv
dv/tests/sal_mbd_test_pkg.sv
dv/tests/sal_system_test_pkg.sv
formal/sal_props.sv
dv/tb/sal_tb_bind.sv
dv/tests/sal_mem_test_pkg.sv
dv/tests/sal_coverage_test_pkg.sv
dv/tests/sal_mutant_test_pkg.sv
dv/tests/sal_review3_test_pkg.sv
dv/tests/sal_stress_test_pkg.sv
dv/tests/sal_progress_test_pkg.sv
dv/tests/sal_review4_test_pkg.sv
dv/tests/sal_one_way_test_pkg.sv
dv/tests/sal_gate_test_pkg.sv
dv/tests/sal_error_path_test_pkg.sv
dv/tb/sal_tb.sv
dv/tb/sal_tb_exit.cpp
