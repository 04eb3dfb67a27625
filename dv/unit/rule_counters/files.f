-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_rule_counters_queue.sv
rtl/vfw_rule_counters_bank.sv
rtl/vfw_rule_counters.sv
dv/unit/rule_counters/tb_rule_counters.sv
