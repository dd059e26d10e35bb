#!/usr/bin/env bash
# =============================================================================
# draw.sh : draws planted-fault lines into the mutant table
# =============================================================================
#
# Usage: dv/mutants/draw.sh [SEED] [COUNT] [FILE ...], from anywhere in the
# repository. Every draw appends COUNT rows (half control, half datapath) to
# dv/mutants/mutants.tsv and never rewrites a row that is already there. A
# later draw needs a new SEED, and lines already in the table are not drawn
# again. FILE limits the draw to those units, for units added after the
# first draw. DRAW_SINCE=REF limits it further to the lines added or changed
# since the merge base of REF and HEAD, for a feature added after the first
# draw.

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

seed=${1:-etna-mutants-1}
count=${2:-30}
shift $(($# < 2 ? $# : 2))
table=dv/mutants/mutants.tsv
work=build/mutants/draw
per_file=2

# -----------------------------------------------------------------------------
# Line scanner and fault operators
# -----------------------------------------------------------------------------
read -r -d '' scanner <<'PY' || true
import re, sys

SKIP_START = re.compile(
    r'^\s*(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|module|'
    r'endmodule|import|genvar|function|endfunction|task|endtask|interface|modport|for\b|`|'
    r'\.[A-Z0-9_]+\s*\(|\)|#\(|[A-Z][A-Z0-9_]*\s*=)')
SKIP_ANY = re.compile(r'\$(error|display|fatal|warning|info|write)|\b(assert|assume|cover|property)\b|\|->|\|=>')
STATEMENT = re.compile(r'\bassign\b|<=|(?<![=!<>])=(?!=)|\bif\s*\(|\?')
CONDITION = re.compile(r'\b(if|case|casez|unique|priority)\b|\belse\b')
FLAG = re.compile(r"(<=|=)\s*1'b[01]\s*;")
CONTROL_NAME = re.compile(
    r'state|valid|vld|ready|rdy|_en$|^en_|enable|count|cnt|busy|done|start|stall|last|first|req|ack|'
    r'grant|abort|flush|hold|held|run|idle|full|empty|push|pop|commit|lock|err|irq|phase|beat|ptr|'
    r'pending|active|load|wait|timer|slot|issue|finish|group|index|row|seq|taken|store|hit|release|'
    r'we$|fire|room|pick|show|shift|wrap|orbit|hot|live|ok$|bad$|good|reached|candidate|unmasked',
    re.I)


def code_of(text):
    cut = text.find('//')
    return text if cut < 0 else text[:cut]


def operand_before(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


# A swapped sign in a bit select mostly points past the vector, so bit
# selects only get the literal off-by-one.
def in_select(code, index):
    return code[:index].count('[') > code[:index].count(']')


def assignment_at(code):
    depth = 0
    for index, char in enumerate(code):
        if char in '([{':
            depth += 1
        elif char in ')]}':
            depth -= 1
        elif depth == 0 and code.startswith('<=', index):
            return index
        elif depth == 0 and char == '=' and code[index - 1:index] not in '=!<>' and code[index + 1:index + 2] != '=':
            return index
    return -1


def target_of(code):
    at = assignment_at(code)
    if at < 0:
        return ''
    left = code[:at]
    depth = 0
    start = 0
    for index, char in enumerate(left):
        if char in '([{':
            depth += 1
        elif char in ')]}':
            depth -= 1
        elif char == ':' and depth == 0:
            start = index + 1
    left = re.sub(r'^\s*assign\b', '', left[start:])
    match = re.match(r'\s*([\w.]+)', left)
    return match.group(1) if match else ''


def nba_index(code):
    at = assignment_at(code)
    return at if at >= 0 and code.startswith('<=', at) and not CONDITION.search(code[:at]) else -1


def matching_paren(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == '(':
            depth += 1
        elif code[index] == ')':
            depth -= 1
            if depth == 0:
                return index
    return -1


def ternary(code):
    question = code.find('?')
    if question < 0 or '?' in code[question + 1:]:
        return None
    depth = 0
    colon = -1
    for index in range(question + 1, len(code)):
        char = code[index]
        if char in '([{':
            depth += 1
        elif char in ')]}' and depth > 0:
            depth -= 1
        elif char == ':' and depth == 0 and colon < 0:
            colon = index
        elif (char in ',;)]}') and depth == 0:
            return (question, colon, index) if colon > 0 else None
    return None


def variants(text):
    code = code_of(text)
    tail = text[len(code):]
    found = []

    def put(operator, start, end, new):
        line = code[:start] + new + code[end:] + tail
        if line != text and (operator, line) not in found:
            found.append((operator, line))

    skip = nba_index(code)

    # Equality and relational
    for match in re.finditer(r'(?<![=!<>])(==|!=)(?!=)', code):
        put('equality', match.start(), match.end(), '!=' if match.group(1) == '==' else '==')
    for match in re.finditer(r'(?<![<>=!\-|])(<=|>=|<|>)(?![<>=])', code):
        if match.start() == skip or not operand_before(code, match.start()):
            continue
        swap = {'<': '<=', '<=': '<', '>': '>=', '>=': '>'}[match.group(1)]
        put('relational', match.start(), match.end(), swap)

    # Logic, bitwise and arithmetic
    for match in re.finditer(r'&&|\|\|', code):
        put('logical', match.start(), match.end(), '||' if match.group() == '&&' else '&&')
    for match in re.finditer(r'(?<![&|~])[&|](?![&|=])', code):
        put('bitwise', match.start(), match.end(), '|' if match.group() == '&' else '&')
    for match in re.finditer(r'(?<![+\-])[+\-](?![+\-:=>])', code):
        if in_select(code, match.start()):
            continue
        if operand_before(code, match.start()) and not re.search(r'\d[eE]$', code[:match.start()]):
            put('arithmetic', match.start(), match.end(), '-' if match.group() == '+' else '+')

    # Constants and literals
    for match in re.finditer(r"1'b[01]", code):
        put('constant', match.start(), match.end(), "1'b0" if match.group() == "1'b1" else "1'b1")
    for match in re.finditer(r"(?<![\w'$])(\d+)'([dD])(\d+)\b|(?<![\w'$.])(\d+)(?![\w'.])", code):
        if match.group(4) is not None:
            put('literal', match.start(), match.end(), str(int(match.group(4)) + 1))
        elif int(match.group(3)) + 1 < (1 << int(match.group(1))):
            put('literal', match.start(), match.end(),
                f"{match.group(1)}'{match.group(2)}{int(match.group(3)) + 1}")

    # Conditions, selects and negations
    for match in re.finditer(r'\bif\s*\(', code):
        close = matching_paren(code, match.end() - 1)
        if close > 0:
            put('condition', match.end() - 1, close + 1, '(!(' + code[match.end():close] + '))')
    select = ternary(code)
    if select:
        question, colon, end = select
        put('ternary', question, end,
            '? ' + code[colon + 1:end].strip() + ' : ' + code[question + 1:colon].strip())
    for match in re.finditer(r'[!~](?![=&|^])', code):
        put('negation', match.start(), match.end(), '')
    return found


def lines(paths):
    for path in paths:
        in_comment = False
        conditional = 0
        for number, text in enumerate(open(path), 1):
            text = text.rstrip('\n')
            code = code_of(text)
            stripped = code.strip()
            if in_comment:
                in_comment = '*/' not in code
                continue
            if '/*' in code:
                in_comment = '*/' not in code
                continue
            if re.match(r'`(ifdef|ifndef)\b', stripped):
                conditional += 1
                continue
            if stripped.startswith('`endif'):
                conditional -= 1
                continue
            if conditional or not stripped or SKIP_START.match(code) or SKIP_ANY.search(code):
                continue
            target = target_of(code)
            if target.startswith('unused') or not STATEMENT.search(code) or not variants(text):
                continue
            counter = target and re.search(r'\b' + re.escape(target) + r'\s*[+\-]', code[assignment_at(code):])
            logic = re.search(r'&&|\|\||(?<![<>=!])(==|!=)|valid|ready', code)
            control = CONDITION.search(code) or FLAG.search(code) or CONTROL_NAME.search(target) or counter or logic
            print(f"{path}\t{number}\t{'control' if control else 'datapath'}")


if sys.argv[1] == 'lines':
    lines(sys.argv[2:])
else:
    text = open(sys.argv[2]).read().split('\n')[int(sys.argv[3]) - 1]
    for operator, line in variants(text):
        print(f'{operator}\t{line}')
PY

# Fixed random stream, so a seed always gives the same draw
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -md sha256 -pbkdf2 -iter 1000 -nosalt </dev/zero 2>/dev/null
}

# -----------------------------------------------------------------------------
# Units and tests
# -----------------------------------------------------------------------------
# Library-cell wrappers and RAM wrappers are left out, and so are the package
# and the interfaces, which hold no logic of their own.
[[ $# -gt 0 ]] || set -- rtl/etn_*.sv
units=()
for path in "$@"; do
  [[ -f $path ]] || { echo "draw.sh: no unit $path"; exit 1; }
  case $path in
    rtl/etn_pkg.sv | rtl/*_if.sv | rtl/etn_ram_*.sv | rtl/etn_clock_gate.sv) ;;
    *) units+=("$path") ;;
  esac
done

test_of() {
  case $1 in
    rtl/etn_bin_lane.sv | rtl/etn_binning.sv)
      echo "unit bin_lane 16" ;;
    rtl/etn_engine.sv | rtl/etn_tree_level.sv | rtl/etn_bin_select.sv | rtl/etn_bin_bank.sv)
      echo "unit engine 16 4" ;;
    rtl/etn_regs.sv | rtl/etn_axil_sub.sv)
      echo "list F16_E4_D4_C1 regs_f16_e4_d4_c1" ;;
    rtl/etn_event_in.sv)
      echo "list F16_E4_D4_C1 ops_f16_e4_d4_c1" ;;
    rtl/etn_spy.sv | rtl/etn_spy_capture.sv | rtl/etn_spy_writer.sv)
      echo "list F16_E4_D4_C1 spy_full_f16_e4_d4_c1" ;;
    rtl/etn_playback.sv)
      echo "list F16_E4_D4_C1 play_contig_f16" ;;
    *)
      echo "list F16_E4_D4_C1 build_f16_e4_d4_c1" ;;
  esac
}

# -----------------------------------------------------------------------------
# Table header and rows already drawn
# -----------------------------------------------------------------------------
mkdir -p "$work"
if [[ ! -f $table ]]; then
  cat > "$table" <<'EOF'
# =============================================================================
# mutants.tsv : planted-fault table for mutation testing
# =============================================================================
#
# Every row is a deliberate test bug. run_mutants.sh applies it to a copy of
# the tree under build/mutants and never to the product RTL. Rows are drawn by
# draw.sh and only ever appended. The test column names a unit testbench
# (unit NAME ARGS), a line of dv/tests/tests.txt with its build (list BUILD
# NAME) or full etna_sim arguments at a build (sim BUILD ARGS). A waiver is
# given only for a mutant proved equivalent, with the proof named.
#
# id	file	line	old	new	class	test	waiver
EOF
fi
taken=$(awk -F'\t' '!/^#/ && NF {print $2 ":" $3}' "$table")
last=$(awk -F'\t' '!/^#/ && NF {sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0} END {print n + 0}' "$table")

# -----------------------------------------------------------------------------
# Lint tree for stillborn faults
# -----------------------------------------------------------------------------
# A fault that does not elaborate is redrawn. It would otherwise only ever
# give a build error, which tells nothing about the tests.
rm -rf "$work/tree"
mkdir -p "$work/tree"
cp -r rtl dv "$work/tree/"

elaborates() {
  local path=$1 text=$2 number=$3 status=0
  cp "$path" "$work/original.sv"
  python3 -c 'import sys
path, number, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = text
open(path, "w").write("\n".join(lines))' "$work/tree/$path" "$number" "$text"
  (cd "$work/tree" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module etn_top \
    -GFEATURES=16 -GENGINES=4 -GDEPTH=4 -GCLASSES=1 \
    -f rtl/etn_top.f -f rtl/etn_sva.f -f dv/macros/macros.f) > "$work/lint.log" 2>&1 || status=1
  cp "$work/original.sv" "$work/tree/$path"
  return $status
}

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
python3 -c "$scanner" lines "${units[@]}" > "$work/lines.tsv"

# Lines of the feature only
if [[ -n ${DRAW_SINCE:-} ]]; then
  base=$(git merge-base "$DRAW_SINCE" HEAD)
  for path in "${units[@]}"; do
    git diff -U0 "$base" -- "$path" | awk -v path="$path" '
      /^@@/ {
        split($3, span, ",")
        first = substr(span[1], 2)
        count = (2 in span) ? span[2] : 1
        for (number = first; number < first + count; number++) print path "\t" number
      }'
  done > "$work/changed.tsv"
  awk -F'\t' 'NR == FNR {changed[$1 FS $2]; next} ($1 FS $2) in changed' \
    "$work/changed.tsv" "$work/lines.tsv" > "$work/lines_changed.tsv"
  mv "$work/lines_changed.tsv" "$work/lines.tsv"
  echo "$(wc -l < "$work/lines.tsv") candidate lines changed since $DRAW_SINCE"
fi

rows=()
next=$last
for class in control datapath; do
  if [[ $class == control ]]; then want=$((count / 2)); else want=$((count - count / 2)); fi
  declare -A used=()
  drawn=0
  while IFS=$'\t' read -r path number _; do
    [[ $drawn -ge $want ]] && break
    grep -qxF "$path:$number" <<< "$taken" && continue
    [[ ${used[$path]:-0} -ge $per_file ]] && continue

    # Operator first, then one of its places on the line
    python3 -c "$scanner" variants "$path" "$number" > "$work/variants.tsv"
    operator=$(cut -f1 "$work/variants.tsv" | sort -u |
      shuf -n 1 --random-source=<(stream "$seed/$path/$number/operator"))
    new=$(awk -F'\t' -v operator="$operator" '$1 == operator {sub(/^[^\t]*\t/, ""); print}' "$work/variants.tsv" |
      shuf -n 1 --random-source=<(stream "$seed/$path/$number/place"))
    old=$(sed -n "${number}p" "$path")
    if ! elaborates "$path" "$new" "$number"; then
      echo "redrawn $path:$number ($operator does not elaborate)"
      continue
    fi

    next=$((next + 1))
    drawn=$((drawn + 1))
    used[$path]=$(( ${used[$path]:-0} + 1 ))
    rows+=("$(printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t-' "$next" "$path" "$number" "$old" "$new" "$class" "$(test_of "$path")")")
    echo "m$(printf %02d "$next") $class $operator $path:$number"
  done < <(awk -F'\t' -v class="$class" '$3 == class' "$work/lines.tsv" |
    shuf --random-source=<(stream "$seed/$class"))
  unset used
  if [[ $drawn -lt $want ]]; then
    echo "draw.sh: only $drawn of $want $class lines could be drawn"
    exit 1
  fi
done

printf '%s\n' "${rows[@]}" >> "$table"
echo "${#rows[@]} rows added to $table (seed $seed)"
