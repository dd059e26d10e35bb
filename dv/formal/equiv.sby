# =============================================================================
# equiv.sby : unit against its fault copy, every output compared
# =============================================================================

[tasks]
model_loader prove
regs prove
reach_model_loader reach
reach_regs reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 24
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal dv/formal/etn_formal_clock.v
--pycode-begin--
unit = (task or "regs").removeprefix("reach_")
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "csr_if", "axi_rd_if", "load_if", "model_bank_if", "clock_gate"))
units = {
    "model_loader": "rtl/etn_crc32.sv",
    "regs": "rtl/etn_axil_sub.sv dv/formal/etn_ram_1r1w_words.sv",
}
output(f"read_slang --no-synthesis-define -I dv/formal --top etn_equiv_{unit} {links} {units[unit]}"
       f" rtl/etn_{unit}.sv mutant/etn_{unit}_mutant.sv dv/formal/etn_equiv_{unit}.sv")
--pycode-end--
prep

[files]
rtl rtl
mutant mutant
dv/formal dv/formal
