# =============================================================================
# scrub_path.sby : forced node and leaf reads of scrub crossings
# =============================================================================

[tasks]
path_f16_d4 path
path_f16_d5 path
reach_f16_d4 reach

[options]
path: mode prove
path: depth 16
reach: mode cover
reach: depth 80
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/etn_formal_clock.v
--pycode-begin--
import re
value = {key: int(number) for key, number in re.findall(r"_([fd])(\d+)", task or "")}
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "time_if", "bin_if", "load_if", "bank_if", "clock_gate", "bin_bank",
                  "and_or3", "bin_select", "tree_level", "engine"))
if task:
    output(f"read_slang --no-synthesis-define --top etn_formal_scrub_path"
           f" -G FEATURES={value['f']} -G DEPTH={value['d']} {links}"
           " dv/formal/etn_ram_1r1w_free.sv dv/formal/etn_ram_sp_free.sv"
           " dv/formal/etn_formal_scrub_path.sv")
--pycode-end--
prep -top etn_formal_scrub_path
--pycode-begin--
if task and task.startswith("reach"):
    output("chformal -assert -remove")
else:
    output("chformal -cover -remove")
--pycode-end--

[files]
rtl rtl
dv/formal dv/formal
