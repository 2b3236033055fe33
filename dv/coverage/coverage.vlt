`verilator_config
// Testbench, reference model and RAM macro models count toward no figure
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*rtl/models/*"
// The twiddle table is a generated constant case table: its lines are data, and counting them per
// instance makes the build far too large
coverage_off -file "*rtl/common/fbk_twiddle_table.sv"
