# =============================================================================
# m01.sby : equivalence proof of planted fault m01
# =============================================================================

[tasks]
--pycode-begin--
for engines in range(4, 17):
    for classes in range(1, 5):
        output(f"reduce_e{engines}_c{classes} reduce")
for engines in (4, 8, 16):
    for depth in range(4, 9):
        for classes in range(1, 5):
            output(f"decision_e{engines}_d{depth}_c{classes} decision")
for features in range(16, 65, 8):
    for depth in range(4, 9):
        output(f"leaf_f{features}_d{depth} leaf")
output("reach_reduce_e4_c1 reach reach_reduce")
output("reach_reduce_e16_c4 reach reach_reduce")
output("reach_decision_e4_d4_c1 reach reach_decision")
output("reach_leaf_f16_d4 reach reach_leaf")
--pycode-end--

[options]
~reach: mode prove
reduce: depth 4
decision: depth 4
reach: mode cover
reach_reduce: depth 40
reach_decision: depth 20
reach_leaf: depth 130
multiclock on

[engines]
leaf: abc pdr
~leaf: smtbmc yices

[script]
read_verilog -formal dv/formal/etn_formal_clock.v
--pycode-begin--
import re
kind = re.search(r"reduce|decision|leaf", task or "reduce").group(0)
value = {key: int(number) for key, number in re.findall(r"_([ecdf])(\d+)", task or "")}
read = "read_slang --no-synthesis-define"
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "leaf_if", "load_if", "score_if", "meta_if", "word_if", "csr_if", "clock_gate"))
if task is None:
    pass
elif kind == "reduce":
    output(f"{read} --no-implicit-memories --top etn_m01_reduce_miter"
           f" -G ENGINES={value['e']} -G CLASSES={value['c']} {links}"
           " dv/formal/etn_ram_1r1w_words.sv rtl/etn_score_reduce.sv"
           " mutant/etn_score_reduce_m01.sv dv/formal/etn_m01_reduce_miter.sv")
elif kind == "decision":
    output(f"{read} --no-implicit-memories --top etn_m01_decision_miter"
           f" -G ENGINES={value['e']} -G DEPTH={value['d']} -G CLASSES={value['c']} {links}"
           " dv/formal/etn_ram_1r1w_words.sv rtl/etn_decision.sv dv/formal/etn_m01_decision_miter.sv")
else:
    output(f"{read} --top etn_m01_leaf_check"
           f" -G FEATURES={value['f']} -G ENGINES=4 -G DEPTH={value['d']} -G CLASSES=1"
           " -f rtl/etn_top.f -f dv/macros/macros.f dv/formal/etn_m01_leaf_check.sv")
--pycode-end--
prep

[files]
rtl rtl
mutant mutant
dv/macros dv/macros
dv/formal dv/formal
