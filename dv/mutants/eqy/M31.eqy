[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_phase_if.sv @GOLD@/rtl/hmp_adapt_cfg_if.sv @GOLD@/rtl/hmp_ram_port_if.sv @GOLD@/rtl/hmp_mac_if.sv @GOLD@/rtl/hmp_lut_if.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_lutgen.sv --top hmp_lutgen --allow-toplevel-iface-ports
prep -top hmp_lutgen
memory_map
opt -full

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_phase_if.sv @GATE@/rtl/hmp_adapt_cfg_if.sv @GATE@/rtl/hmp_ram_port_if.sv @GATE@/rtl/hmp_mac_if.sv @GATE@/rtl/hmp_lut_if.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_lutgen.sv --top hmp_lutgen --allow-toplevel-iface-ports
prep -top hmp_lutgen
memory_map
opt -full

# the stuck bit is the low bit of lane 0, which the next statement of the
# block assigns again, so the default block drives the same operands
# one partition per signal rather than per bit keeps the run within minutes
[collect hmp_lutgen]
group /(.*)/ \1

[strategy sat]
use sat
depth 5
