[tasks]
entries2

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
entries2: read_slang -DSYNTHESIS -DBLR_NO_SVA -DBLR_FORMAL -DBLR_WBB_ENTRIES=2 --top blr_mem_wbb_formal blr_pkg.sv blr_ram_pkg.sv blr_ram_1r1w_macro.sv blr_ram_1r1w.sv blr_rr_arb.sv blr_prio_enc.sv blr_onehot_to_bin.sv blr_mem_wbb.sv blr_mem_wbb_check.sv blr_mem_wbb_formal.sv
prep -top blr_mem_wbb_formal

[files]
rtl/include/blr_assert.svh
rtl/include/blr_ram_backdoor.svh
rtl/pkg/blr_pkg.sv
rtl/common/blr_ram_pkg.sv
rtl/common/blr_ram_1r1w_macro.sv
rtl/common/blr_ram_1r1w.sv
rtl/common/blr_rr_arb.sv
rtl/common/blr_prio_enc.sv
rtl/common/blr_onehot_to_bin.sv
rtl/memport/blr_mem_wbb.sv
formal/blr_check.svh
formal/blr_mem_wbb_check.sv
formal/blr_mem_wbb_formal.sv
