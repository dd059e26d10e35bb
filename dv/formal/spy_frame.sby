# =============================================================================
# spy_frame.sby : spy frames hold the crossings their status records claim
# =============================================================================

[tasks]
frame_f16 frame
held_f16 held
reach_f16 reach

[options]
~reach: mode bmc
frame: depth 56
held: depth 50
reach: mode cover
reach: depth 56

[engines]
~reach: abc bmc3
reach: smtbmc yices

[script]
--pycode-begin--
features = {"f16": 16, "f24": 24, "f64": 64}[(task or "frame_f16").split("_")[-1]]
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "time_if", "feat_if", "meta_if", "word_if", "csr_if", "axi_rd_if",
                  "axi_wr_if", "clock_gate", "and_or3", "ram_1r1w", "fifo"))
reach = " -D REACH" if (task or "").startswith("reach") else ""
output(f"read_slang --no-synthesis-define -D FORMAL{reach} --top etn_formal_spy_frame -G FEATURES={features}"
       f" {links} -f dv/macros/macros.f rtl/etn_spy_capture.sv rtl/etn_spy_writer.sv rtl/etn_spy.sv"
       " rtl/etn_axi_port.sv rtl/sva/etn_spy_sva.sv dv/formal/etn_formal_spy_frame.sv")
--pycode-end--
prep -top etn_formal_spy_frame
flatten
--pycode-begin--
# Each task keeps its own properties
groups = {
    "frame": "f_frame_lines f_tracked f_desc_before_fill",
    "held": "f_aw_held f_w_held f_w_last f_aw_after_w f_pairs_tracked",
}
group = (task or "frame_f16").rsplit("_", 1)[0]
if group == "reach":
    output("chformal -assert -remove")
    output("select -assert-count 1 t:$check r:FLAVOR=cover %i")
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
