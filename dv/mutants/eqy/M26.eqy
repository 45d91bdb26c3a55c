[gold]
read_slang -I rtl/include rtl/mdk_adp_start.v --top mdk_adp_start
prep -top mdk_adp_start

[gate]
read_slang -I rtl/include build/eqy/M26/mdk_adp_start.v --top mdk_adp_start
prep -top mdk_adp_start

[strategy sat]
use sat
depth 5
