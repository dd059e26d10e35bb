# =============================================================================
# m42.sby : equivalence proof of planted fault m42
# =============================================================================

[tasks]
--pycode-begin--
# loader against its fault copy (part a) and its CRC lemma
output("loader prove yices")
output("crc prove pdr")
# readers of the bank outputs against themselves (part b)
for unit in ("binning", "reduce", "decision", "event_in", "regs"):
    output(f"{unit} prove bitwuzla")
for engine in range(4):
    output(f"engine_e{engine}_d4 engine prove bitwuzla")
output("engine_e0_d5 engine prove bitwuzla")
# RAM lemma for every RAM shape of those units
for words, width in ((4, 16), (8, 16), (16, 16), (32, 16), (64, 16), (128, 16), (256, 16),
                     (160, 16), (160, 14), (320, 16)):
    output(f"ram_sp_w{words}_b{width} ram prove bitwuzla")
for words, width in ((4, 128), (32, 139), (20, 14), (40, 14), (80, 14),
                     (2, 18), (2, 20), (4, 45)):
    output(f"ram_1r1w_w{words}_b{width} ram prove bitwuzla")
# reachability
for unit in ("loader", "binning", "reduce", "decision", "event_in", "regs"):
    output(f"reach_{unit} reach")
output("reach_engine_e0_d4 engine reach")
--pycode-end--

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 12
multiclock on

[engines]
yices: smtbmc yices
pdr: abc pdr
bitwuzla: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_verilog -formal dv/formal/etn_formal_clock.v
--pycode-begin--
import re
name = (task or "loader").removeprefix("reach_")
kind = re.sub(r"_[ewbd]\d+", "", name).removeprefix("ram_")
value = {key: int(number) for key, number in re.findall(r"_([ewbd])(\d+)", name)}
read = "read_slang --no-synthesis-define -I dv/formal"
build = {"FEATURES": 16, "ENGINES": 4, "DEPTH": value.get("d", 4), "CLASSES": 1,
         "ENGINE_ID": value.get("e", 0), "WORDS": value.get("w", 0), "WIDTH": value.get("b", 0)}
links = " ".join("rtl/etn_" + link + ".sv" for link in
                 ("pkg", "csr_if", "axi_rd_if", "load_if", "model_bank_if", "feat_if", "bin_if",
                  "bank_if", "leaf_if", "score_if", "meta_if", "word_if", "time_if", "play_if",
                  "clock_gate"))
pins = "dv/formal/etn_m42_ram_sp_pins.sv dv/formal/etn_m42_ram_1r1w_pins.sv"
def top(miter, params, files):
    sizes = " ".join(f"-G {key}={build[key]}" for key in params)
    output(f"{read} --top etn_m42_{miter}_miter {sizes} {links} {files}"
           f" dv/formal/etn_m42_{miter}_miter.sv")
if task is None:
    pass
elif kind == "loader":
    top("loader", ("FEATURES", "ENGINES", "DEPTH", "CLASSES"),
        "dv/formal/etn_m42_crc32_shared.sv rtl/etn_model_loader.sv mutant/etn_model_loader_m42.sv")
elif kind == "crc":
    top("crc32", (), "rtl/etn_crc32.sv")
elif kind == "binning":
    top("binning", ("FEATURES",),
        f"{pins} rtl/etn_cut_queue.sv rtl/etn_bin_lane.sv rtl/etn_binning.sv")
elif kind == "engine":
    top("engine", ("FEATURES", "DEPTH", "ENGINE_ID"),
        f"{pins} rtl/etn_and_or3.sv rtl/etn_bin_select.sv rtl/etn_tree_level.sv rtl/etn_engine.sv")
elif kind == "reduce":
    top("reduce", ("ENGINES", "CLASSES"), f"{pins} rtl/etn_score_reduce.sv")
elif kind == "decision":
    top("decision", ("ENGINES", "DEPTH", "CLASSES"), f"{pins} rtl/etn_decision.sv")
elif kind == "event_in":
    top("event_in", ("FEATURES", "ENGINES", "DEPTH"), f"{pins} rtl/etn_event_in.sv")
elif kind == "regs":
    top("regs", ("FEATURES", "ENGINES", "DEPTH", "CLASSES"),
        "rtl/etn_axil_sub.sv dv/formal/etn_ram_1r1w_words.sv rtl/etn_regs.sv")
elif kind in ("sp", "1r1w"):
    top(f"ram_{kind}", ("WORDS", "WIDTH"), f"dv/formal/etn_m42_ram_{kind}.sv")
--pycode-end--
prep

[files]
rtl rtl
mutant mutant
dv/formal dv/formal
