`verilator_config
// The testbench mixes int, longint and enum arithmetic on purpose
lint_off -rule WIDTHEXPAND -file "*/tb_egress.sv"
lint_off -rule WIDTHTRUNC -file "*/tb_egress.sv"
lint_off -rule WIDTHEXPAND -file "*/tb_scoreboard.sv"
lint_off -rule WIDTHTRUNC -file "*/tb_scoreboard.sv"
