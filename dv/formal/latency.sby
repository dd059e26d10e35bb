# =============================================================================
# latency.sby : release schedule of the latency sequencer
# =============================================================================

[tasks]
seq_e4_d4
seq_e5_d5
seq_e8_d4
seq_e16_d6
seq_e16_d8
reach_e4_d4 reach

[options]
~reach: mode prove
~reach: depth 8
reach: mode cover
reach: depth 120
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/etn_formal_clock.v
--pycode-begin--
import re
value = {key: int(number) for key, number in re.findall(r"_([ed])(\d+)", task or "")}
links = " ".join("rtl/etn_" + name + ".sv" for name in
                 ("pkg", "time_if", "word_if", "csr_if", "clock_gate", "latency_seq"))
if task:
    output(f"read_slang -DFORMAL --no-synthesis-define --top etn_latency_seq_proof"
           f" -G ENGINES={value['e']} -G DEPTH={value['d']} {links}"
           " dv/formal/etn_ram_1r1w_words.sv rtl/sva/etn_latency_seq_sva.sv"
           " dv/formal/etn_latency_seq_proof.sv")
--pycode-end--
prep -top etn_latency_seq_proof

[files]
rtl rtl
dv/formal dv/formal
