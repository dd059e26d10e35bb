# =============================================================================
# spy_frame.sby : spy frames hold the crossings their status records claim
# =============================================================================

[tasks]
frame_f16 frame proof
deep_l1_f16 deep proof
deep_l2_f16 deep proof
held_f16 held proof
reach_f16 reach cover
wrap_f16 wrap cover
full_f16 full cover

[options]
proof: mode bmc
cover: mode cover
frame: depth 56
deep: depth 64
held: depth 50
reach: depth 56
wrap: depth 86
full: depth 876
full: skip 850

[engines]
frame: abc bmc3
deep: abc bmc3
held: abc bmc3
reach: smtbmc yices
wrap: btor btormc
full: btor btormc

[script]
--pycode-begin--
features = {"f16": 16, "f24": 24, "f64": 64}[(task or "frame_f16").split("_")[-1]]
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "time_if", "feat_if", "meta_if", "word_if", "csr_if", "axi_rd_if",
                  "axi_wr_if", "clock_gate", "and_or3", "ram_1r1w", "fifo"))
defines = {"deep_l1": " -D DEEP=1", "deep_l2": " -D DEEP=2", "reach": " -D REACH",
           "wrap": " -D REACH -D WRAP", "full": " -D REACH -D FULL"}
defines = defines.get((task or "frame_f16").rsplit("_", 1)[0], "")
output(f"read_slang --no-synthesis-define -D FORMAL{defines} --top etn_formal_spy_frame -G FEATURES={features}"
       f" {links} -f dv/macros/macros.f rtl/etn_spy_capture.sv rtl/etn_spy_writer.sv rtl/etn_spy.sv"
       " rtl/etn_axi_port.sv rtl/sva/etn_write_pairing.sv rtl/sva/etn_spy_sva.sv dv/formal/etn_formal_spy_frame.sv")
--pycode-end--
prep -top etn_formal_spy_frame
flatten
--pycode-begin--
# Each task keeps its own properties
groups = {
    "frame": "f_frame_lines f_tracked f_desc_before_fill",
    "held": "f_aw_held f_w_held f_w_last f_aw_after_w f_pairs_tracked",
}
groups["deep_l1"] = groups["deep_l2"] = groups["frame"]
covers = {"reach": "r_status", "wrap": "r_lap_second", "full": "r_truncate r_skip"}
group = (task or "frame_f16").rsplit("_", 1)[0]
if group in covers:
    output("chformal -assert -remove")
    names = covers[group].split()
    keep = " ".join(f"*/{name}" for name in names) + " %u" * (len(names) - 1)
    output(f"chformal -cover -remove */* {keep} %d")
    output(f"select -assert-count {len(names)} t:$check r:FLAVOR=cover %i")
else:
    names = groups[group].split()
    keep = " ".join(f"*/*.{name}" for name in names) + " %u" * (len(names) - 1)
    output(f"chformal -assert -remove */*.f_* {keep} %d")
    output("select -assert-count " + str(len(names)) + " t:$check r:FLAVOR=assert %i")
    output("chformal -cover -remove")
--pycode-end--

[files]
rtl rtl
dv/macros dv/macros
dv/formal dv/formal
