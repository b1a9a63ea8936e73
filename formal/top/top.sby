[tasks]
zeroize zeroize_model default
zeroize_cover zeroize_model default
order order_model order_plain
order_cover order_model order_plain
order_control order_model

[options]
zeroize: mode prove
zeroize_cover: mode cover
zeroize_cover: depth 50
order: mode bmc
order: depth 140
order: timeout 900
order_cover: mode cover
order_cover: depth 140
order_cover: timeout 900
order_control: mode bmc
order_control: depth 40
order_control: expect fail
order_control: timeout 900

[engines]
zeroize: abc pdr
zeroize_cover: smtbmc yices
order: abc bmc3
order_cover: smtbmc yices
order_control: smtbmc yices

[script]
# The order tasks run with a two-stage lane and short queues, so that a
# stealing pair reaches egress in fewer cycles. Every unit is sized from the
# package, so the edit reaches the lanes' delay lines as well.
order_model: !sed -f common/sj_pkg_short.sed rtl/sj_pkg.sv > sj_pkg_fv.sv
order_model: !test "$(grep -c -e 'LaneLatency = 2;' -e 'EgressDepth = 8;' -e 'ChunkBufBeats = 8;' -e 'EgressHeaderDepth = 4;' -e 'TweakQueueDepth = 4;' -e 'FirstTweakDepth = 2;' -e 'IoBytesW = 14;' sj_pkg_fv.sv)" = 7
zeroize_model: read_slang -G CheckOrder=0 -y rtl/common -y rtl/aes -y rtl/ctx -y rtl/egress -y rtl/ingress -y rtl/keymgr -y rtl/scope -y rtl/seq -y rtl/cts -y rtl/tweak --top sj_top_fv rtl/sj_pkg.sv rtl/aes/sj_aes_pkg.sv top/sj_fv_pkg.sv top/sj_aes_lane.sv top/sj_regs.sv top/sj_keymgr_unwrap.sv rtl/sj_top.sv top/sj_top_fv.sv
# The control task swaps the first two bytes of every egress beat in a copy of
# the egress unit and must fail
order_control: !sed -e 's/assign m_tdata         = beat_out.data;/assign m_tdata = {beat_out.data[BeatW-1:16], beat_out.data[7:0], beat_out.data[15:8]};/' rtl/egress/sj_egress.sv > sj_egress_swap.sv
order_control: !test "$(grep -c 'beat_out.data\[7:0\], beat_out.data\[15:8\]' sj_egress_swap.sv)" = 1
order_plain: read_slang -G CheckZeroize=0 -y rtl/common -y rtl/aes -y rtl/ctx -y rtl/egress -y rtl/ingress -y rtl/keymgr -y rtl/scope -y rtl/seq -y rtl/cts -y rtl/tweak --top sj_top_fv sj_pkg_fv.sv rtl/aes/sj_aes_pkg.sv top/sj_fv_pkg.sv top/sj_aes_lane.sv top/sj_regs.sv top/sj_keymgr_unwrap.sv top/sj_gf128_mul.sv rtl/sj_top.sv top/sj_top_fv.sv
order_control: read_slang -G CheckZeroize=0 -y rtl/common -y rtl/aes -y rtl/ctx -y rtl/egress -y rtl/ingress -y rtl/keymgr -y rtl/scope -y rtl/seq -y rtl/cts -y rtl/tweak --top sj_top_fv sj_pkg_fv.sv rtl/aes/sj_aes_pkg.sv top/sj_fv_pkg.sv top/sj_aes_lane.sv top/sj_regs.sv top/sj_keymgr_unwrap.sv top/sj_gf128_mul.sv sj_egress_swap.sv rtl/sj_top.sv top/sj_top_fv.sv
setundef -anyseq
prep -top sj_top_fv
order_model: select -assert-count 1 w:dut.u_scope.table_q
order_model: cutpoint w:dut.u_scope.table_q
memory_map
opt -fast

[files]
rtl
top formal/top
common formal/common
