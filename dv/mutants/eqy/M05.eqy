[gold]
read_slang -I rtl/include rtl/mdk_prs_rot.v rtl/mdk_prs_rp.v --top mdk_prs_rp
prep -top mdk_prs_rp

[gate]
read_slang -I rtl/include rtl/mdk_prs_rot.v build/eqy/M05/mdk_prs_rp.v --top mdk_prs_rp
prep -top mdk_prs_rp

[strategy sat]
use sat
depth 5
