# =============================================================================
# play_buffer.sby : playback line buffer reservation and hand-over
# =============================================================================

[tasks]
handover_f16 handover prove
account_f16 account prove
reach_f16 reach

[options]
~reach: mode prove
account: depth 8
reach: mode cover
reach: depth 160
multiclock on

[engines]
handover: abc pdr
account: smtbmc yices
reach: smtbmc yices

[script]
read_verilog -formal dv/formal/etn_formal_clock.v
--pycode-begin--
features = {"f16": 16, "f24": 24, "f32": 32}[(task or "handover_f16").split("_")[-1]]
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "time_if", "csr_if", "axi_rd_if", "play_if", "clock_gate", "ram_1r1w"))
reach = " -D REACH" if (task or "").startswith("reach") else ""
output(f"read_slang --no-synthesis-define -D FORMAL{reach} --top etn_formal_play_buffer -G FEATURES={features}"
       f" {links} -f dv/macros/macros.f rtl/etn_playback.sv rtl/sva/etn_playback_sva.sv"
       " dv/formal/etn_formal_play_buffer.sv")
--pycode-end--
prep -top etn_formal_play_buffer
flatten
--pycode-begin--
# Each task keeps its own properties
groups = {
    "handover": "f_beat_window f_beats_done f_miss_take f_owed_or_buffered",
    "account": "f_reserved_max f_buffered_reserved f_lines_held f_owed_in_flight f_debt h_reads h_state h_arrive h_tail h_beats h_request h_pending",
}
group = (task or "handover_f16").rsplit("_", 1)[0]
if group == "reach":
    output("chformal -assert -remove")
    output("select -assert-count 3 t:$check r:FLAVOR=cover %i")
else:
    names = groups[group].split()
    keep = " ".join(f"*/*.{name} */{name} %u" for name in names) + " %u" * (len(names) - 1)
    output(f"chformal -assert -remove */*.f_* */h_* %u {keep} %d")
    output("select -assert-count " + str(len(names)) + " t:$check r:FLAVOR=assert %i")
    output("chformal -cover -remove")
--pycode-end--

[files]
rtl rtl
dv/macros dv/macros
dv/formal dv/formal
