# =============================================================================
# bank.sby : model bank ownership, crossing bank, swap point and shadow
# =============================================================================

[tasks]
control
cut
reach

[options]
~reach: mode prove
~reach: depth 8
reach: mode cover
reach: depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/etn_formal_clock.v
--pycode-begin--
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "csr_if", "play_if", "time_if", "feat_if", "meta_if", "model_bank_if",
                  "axi_rd_if", "load_if", "bin_if", "clock_gate", "ram_sp",
                  "event_in", "crc32", "model_loader", "cut_queue", "bin_lane", "binning"))
output(f"read_slang --no-synthesis-define --top etn_formal_bank {links}"
       " -f dv/macros/macros.f dv/formal/etn_ram_1r1w_words.sv dv/formal/etn_formal_bank.sv")
--pycode-end--
prep -top etn_formal_bank
flatten
--pycode-begin--
# Each task keeps its own properties and the helpers they need
groups = {
    "control": "f_write_owner f_write_target f_reading f_meta_bank f_feat_bank"
               " f_swap_point f_swap_flips f_active_change f_pending_shadow",
    "cut": "f_cut_owner f_cut_target",
}
helpers = {"control": ["h_*"], "cut": ["h_*", "q_*"]}
def union(items):
    return " ".join(f"*/{item} */*.{item} %u" for item in items) + " %u" * (len(items) - 1)
if task == "reach":
    output("chformal -assert -remove")
    output("select -assert-count 7 t:$check r:FLAVOR=cover %i")
else:
    names = groups[task or "control"].split()
    keep = union(names + helpers[task or "control"])
    output(f"chformal -assert -remove {union(['f_*', 'h_*', 'q_*'])} {keep} %d")
    output(f"select -assert-count {len(names)} {union(names)} t:$check %i")
    output("chformal -cover -remove")
--pycode-end--

[files]
rtl rtl
dv/macros dv/macros
dv/formal dv/formal
