# =============================================================================
# axi_port.sby : AXI4 port arbitration, routing and write bursts
# =============================================================================

[tasks]
held
route
count
burst
reach

[options]
~reach: mode prove
~reach: depth 6
reach: mode cover
reach: depth 40

[engines]
held: abc pdr
route: abc pdr
count: smtbmc yices
burst: smtbmc yices
reach: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL --top etn_formal_axi_port rtl/etn_pkg.sv rtl/etn_axi_rd_if.sv rtl/etn_axi_wr_if.sv rtl/etn_fifo.sv rtl/etn_axi_port.sv rtl/sva/etn_write_pairing.sv rtl/sva/etn_axi_port_sva.sv dv/formal/etn_formal_axi_port.sv
prep -top etn_formal_axi_port
flatten
--pycode-begin--
# Each task keeps its own properties and induction helpers
groups = {
    "held": "f_ar_held f_aw_held f_w_held",
    "route": "f_ar_source f_ar_taken f_r_routed f_b_routed",
    "count": "f_in_flight f_writes_out f_loader_bound",
    "burst": "f_w_last f_aw_after_w f_pairs_tracked",
}
helpers = "h_outstanding h_reads_split h_play_reads h_writes h_ahead h_beat h_source h_source_len h_pair_len h_queued_len"
if task == "reach":
    output("chformal -assert -remove")
    output("select -assert-count 4 t:$check r:FLAVOR=cover %i")
else:
    names = groups[task or "held"].split()
    checked = " ".join(f"*/*.{name} */{name} %u" for name in names) + " %u" * (len(names) - 1)
    output(f"select -assert-count {len(names)} {checked} t:$check %i")
    if task in ("count", "burst"):
        names += helpers.split()
    keep = " ".join(f"*/*.{name} */{name} %u" for name in names) + " %u" * (len(names) - 1)
    output(f"chformal -assert -remove */*.f_* */h_* */*.h_* %u %u {keep} %d")
    output("chformal -cover -remove")
--pycode-end--

[files]
rtl rtl
dv/formal dv/formal
