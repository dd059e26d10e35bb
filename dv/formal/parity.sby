# =============================================================================
# parity.sby : node parity from the loader write bus to the engine check
# =============================================================================

[tasks]
e4_d4
e9_d5

[options]
mode prove
depth 16
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/etn_formal_clock.v
--pycode-begin--
import re
value = {key: int(number) for key, number in re.findall(r"([ed])(\d+)", task or "")}
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "csr_if", "model_bank_if", "axi_rd_if", "load_if", "bank_if",
                  "clock_gate", "crc32", "model_loader", "and_or3", "bin_select",
                  "tree_level", "engine"))
# The watched engine is the last one, the first lane of the second group at
# ENGINES 9
if task:
    output(f"read_slang --no-synthesis-define --top etn_formal_parity"
           f" -G ENGINES={value['e']} -G DEPTH={value['d']} -G ENGINE_ID={value['e'] - 1}"
           f" {links} dv/formal/etn_ram_1r1w_watch.sv dv/formal/etn_ram_sp_watch.sv"
           " dv/formal/etn_formal_parity.sv")
--pycode-end--
prep -top etn_formal_parity

[files]
rtl rtl
dv/formal dv/formal
