[gold]
read_slang -I rtl/include -D MDK_ENABLE_VIEW rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_fifo.v rtl/mdk_axw_iss.v --top mdk_axw_iss
prep -top mdk_axw_iss

[gate]
read_slang -I rtl/include -D MDK_ENABLE_VIEW rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_fifo.v build/eqy/M39/mdk_axw_iss.v --top mdk_axw_iss
prep -top mdk_axw_iss

[strategy sat]
use sat
depth 5
