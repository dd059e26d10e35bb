# =============================================================================
# tree_path.sby : bin search, level compare and sorted list proofs
# =============================================================================

[tasks]
lane_f16 lane
lane_f24 lane
level_f16 level
level_f64 level
lemma

[options]
mode prove
lane: depth 9
level: depth 3
lemma: depth 2

[engines]
lane: smtbmc yices
level: smtbmc yices
lemma: smtbmc bitwuzla

[script]
--pycode-begin--
import re
features = re.findall(r"_f(\d+)", task or "")
if task == "lemma":
    output("read_slang --top etn_tree_path_lemma rtl/etn_pkg.sv dv/formal/etn_tree_path_lemma.sv")
    output("prep -top etn_tree_path_lemma")
elif task:
    check = 0 if task.startswith("lane") else 1
    output(f"read_slang --no-synthesis-define --top etn_tree_path_check"
           f" -G FEATURES={features[0]} -G CHECK={check}"
           " rtl/etn_pkg.sv rtl/etn_load_if.sv dv/formal/etn_ram_sp_table.sv"
           " dv/formal/etn_ram_1r1w_table.sv"
           " rtl/etn_and_or3.sv rtl/etn_bin_select.sv rtl/etn_bin_lane.sv"
           " rtl/etn_tree_level.sv dv/formal/etn_tree_path_check.sv")
    output("prep -top etn_tree_path_check")
--pycode-end--

[files]
rtl rtl
dv/formal dv/formal
