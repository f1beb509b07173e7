[gold]
read_slang -D SYNTHESIS gold/rtl/fbp_eb_arbiter.sv gold/dv/mutants/equiv/fbp_eb_arbiter_sizes.sv --top fbp_eb_arbiter_sizes
prep -top fbp_eb_arbiter_sizes

[gate]
read_slang -D SYNTHESIS gate/rtl/fbp_eb_arbiter.sv gold/dv/mutants/equiv/fbp_eb_arbiter_sizes.sv --top fbp_eb_arbiter_sizes
prep -top fbp_eb_arbiter_sizes

[strategy sat]
use sat
depth 5
