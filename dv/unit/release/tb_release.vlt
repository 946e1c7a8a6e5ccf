`verilator_config
// The testbench mixes int, longint and enum arithmetic on purpose
lint_off -rule WIDTHEXPAND -file "*/tb_release.sv"
lint_off -rule WIDTHTRUNC -file "*/tb_release.sv"
lint_off -rule WIDTHEXPAND -file "*/tb_release_rate.sv"
lint_off -rule WIDTHTRUNC -file "*/tb_release_rate.sv"
lint_off -rule WIDTHEXPAND -file "*/tb_release_lanes.sv"
lint_off -rule WIDTHTRUNC -file "*/tb_release_lanes.sv"
