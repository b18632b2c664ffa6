[gold]
read_slang --top m35_view -G NORMALIZE_INPUT=GOLD_NORMALIZE ROOT/rtl/pkg/nv_pkg.sv ROOT/rtl/ctu/nv_ctu_pkg.sv GOLD_STEP HERE/m35_view.sv
prep -top m35_view
flatten

[gate]
read_slang --top m35_view -G NORMALIZE_INPUT=GATE_NORMALIZE ROOT/rtl/pkg/nv_pkg.sv ROOT/rtl/ctu/nv_ctu_pkg.sv GATE_STEP HERE/m35_view.sv
prep -top m35_view
flatten

[strategy pdr]
use sby
engine abc pdr

[match *]
nodefault
gold-match i_*
gold-match o_*

[collect *]
group o_state*
