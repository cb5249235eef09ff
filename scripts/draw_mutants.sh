#!/usr/bin/env bash
# Draw mutant lines
#
# Usage: scripts/draw_mutants.sh                        first draw of 30 rows
#        scripts/draw_mutants.sh --add N                append N more rows (N even)
#        scripts/draw_mutants.sh --add N --since REV    the same, on lines changed since REV
#
# The first draw runs once and the table is committed before any mutant runs.
# Later draws only append rows, on lines not yet in the table, from their own
# random stream, so the rows already there never change. With --since, only
# the lines that git diff shows as added or changed between commit REV and
# the work tree are candidates, so a draw can aim at one change.
#
# Draws 1 to 3 give each unit one test. From draw 4 on, a row's test is the
# unit testbench of its file where one exists, because it is the fastest.
#
# Candidate lines come from the units' files in rtl/ (mrg_pkg.sv, the top and
# the library are left out). A line is skipped when it is blank, a comment, a
# declaration, a port connection, a loop or generate header, the reset test,
# or lies inside an `ifndef SYNTHESIS block (assertions and their helpers).
#
# A candidate is control when it is an if condition, a case item, or assigns a
# compare result or a signal named for state, enable, valid, ready or a similar
# flag (a name part equal to such a word, or ending in one of four letters or
# more, as awready does); every other candidate is data. Each fault acts on the first match in
# the line's expression (the right-hand side of an assignment, or the
# condition of an if), outside bit selects. The fault operators, in order:
#   eq  == to !=         ne  != to ==         le  <= to <       lt  < to <=
#   ge  >= to >          gt  > to >=          lor && to ||      lor2 || to &&
#   and & to |           or  | to &           add + to -        sub - to +
#   not drop a !         inv invert an if condition
#   bit 1'b0 and 1'b1, '0 and '1 swapped      off a decimal constant plus one
#   mux swap the arms of a single ?:
# Of the operators that apply to a line, the one at index (line mod count)
# is taken. Lines with none are not candidates.
set -euo pipefail

cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
add=0
since=
while [ $# -gt 0 ]; do
  case $1 in
    --add) add=${2:?--add needs a row count}; shift 2 ;;
    --since) since=${2:?--since needs a commit}; shift 2 ;;
    *) echo "draw: unknown argument $1" >&2; exit 2 ;;
  esac
done
if [ -n "$since" ] && ! git rev-parse -q --verify "$since^{commit}" >/dev/null; then
  echo "draw: $since names no commit" >&2
  exit 2
fi

# Unit files and the test expected to catch each unit's faults
units="ord_rx ref collar dec oid expo exec thr vol band cfg leg pos luld stp"
declare -A unit_test=(
  [ord_rx]=malformed [ref]=band_live [collar]=reasons [dec]=random
  [oid]=tb_mrg_oid [expo]=tb_mrg_expo [exec]=reports [thr]=reasons
  [vol]=tb_mrg_vol_band [band]=tb_mrg_vol_band [band_sqrt]=tb_mrg_band_sqrt
  [cfg]=cfg_commits [leg]=tb_mrg_leg [leg_lane]=tb_mrg_leg_lane [pos]=tb_mrg_pos [luld]=tb_mrg_luld
  [stp]=tb_mrg_stp
)

# Unit testbenches by file, for draw 4 on (files not listed keep their unit's test)
declare -A file_test=(
  [ref]=tb_mrg_ref [thr]=tb_mrg_thr [thr_bucket]=tb_mrg_thr
  [exec]=tb_mrg_exec [exec_rx]=tb_mrg_exec [exec_merge]=tb_mrg_exec [exec_amt]=tb_mrg_exec_amt
  [cfg]=tb_mrg_cfg [cfg_pkg]=tb_mrg_cfg [cfg_stage]=tb_mrg_cfg
  [pos]=tb_mrg_pos [pos_ord]=tb_mrg_pos [pos_rpt]=tb_mrg_pos [luld]=tb_mrg_luld
  [stp]=tb_mrg_stp [stp_ord]=tb_mrg_stp [stp_rpt]=tb_mrg_stp
)
files=()
for unit in $units; do
  for file in rtl/mrg_"$unit".sv rtl/mrg_"$unit"_*.sv; do
    [ -f "$file" ] && files+=("$file")
  done
done

# List every candidate with its fault
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
python3 - "${files[@]}" >"$candidates" <<'EOF'
import re, sys

DECL = set("""logic wire reg bit byte int integer shortint longint genvar parameter
localparam typedef input output inout import export var const string automatic
function endfunction task endtask module endmodule package endpackage struct enum
union interface modport""".split())
STMT = set("""if else case casez casex unique unique0 priority return assign begin end
for foreach while always always_ff always_comb always_latch initial final
endcase default generate endgenerate""".split())
CONTROL = set("""valid ready en enable state busy done full empty hit match ok pass accept
take pending credit stall kill last first sel grant req ack start stop flag held insert
push pop commit drop init known fire wait gated clear trigger""".split())
ASSIGN = re.compile(r"^((?:assign\s+)?(?:\{[^}]*\}|[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.\w+(?:\s*\[[^\]]*\])*)*)\s*)(<=|=)(?!=)")

def masked(text):
    # Blank out bit selects so that faults never land in an index
    out, depth = [], 0
    for ch in text:
        depth += ch == "["
        out.append(" " if depth else ch)
        depth -= ch == "]" and depth > 0
    return "".join(out)

def faults(region, is_if):
    m = masked(region)
    ops = [
        ("eq", r"(?<![=!<>])==(?!=)", "!="), ("ne", r"!=(?!=)", "=="),
        ("le", r"<=", "<"), ("lt", r"(?<![<])<(?![<=])", "<="),
        ("ge", r">=", ">"), ("gt", r"(?<![>=\-|])>(?![>=])", ">="),
        ("land", r"&&", "||"), ("lor", r"\|\|", "&&"),
        ("and", r"(?<!&)&(?![&=])", "|"), ("or", r"(?<!\|)\|(?![|=\-])", "&"),
        ("add", r"(?<![+])\+(?![+:=])", "-"), ("sub", r"(?<![-])-(?![-:>=])", "+"),
        ("not", r"!(?!=)", ""),
        ("bit", r"1'b[01]|(?<![\w'])'[01]\b", None),
        ("off", r"(?<![\w'.])\d+(?![\w'.])|(?<=')[dh][0-9a-fA-F]+\b", None),
    ]
    found = []
    for name, pattern, new in ops:
        hit = re.search(pattern, m)
        if not hit:
            continue
        old = region[hit.start():hit.end()]
        if name == "bit":
            new = old[:-1] + "10"[int(old[-1])]
        elif name == "off":
            base = 16 if old[0] == "h" else 10
            digits = old.lstrip("dh")
            value = int(digits, base) + 1
            new = old[: len(old) - len(digits)] + (format(value, "x") if base == 16 else str(value))
        found.append((name, hit.start(), hit.end(), new))
    if is_if:
        found.append(("inv", 0, len(region), "!(" + region + ")"))
    if m.count("?") == 1 and m.count(":") == 1 and m.index("?") < m.index(":"):
        ask, colon = m.index("?"), m.index(":")
        a = region[ask + 1:colon].strip()
        b = region[colon + 1:].rstrip().rstrip(";").strip()
        if a and b and all(arm.count(o) == arm.count(c) for arm in (a, b) for o, c in ("()", "{}")):
            end = region.index(b, colon)
            found.append(("mux", ask + 1, end + len(b), " " + b + " : " + a))
    return found

for path in sys.argv[1:]:
    name = path.split("/")[-1][4:-3]
    unit = next(
        u for u in "ord_rx ref collar dec oid expo exec thr vol band cfg leg pos luld stp".split()
        if name == u or name.startswith(u + "_"))
    skip_depth, in_block, in_typedef, in_assert = 0, False, False, False
    for number, raw in enumerate(open(path), 1):
        line = raw.rstrip("\n")
        code = line
        if in_block:
            if "*/" not in code:
                continue
            code, in_block = code.split("*/", 1)[1], False
        if "/*" in code:
            code, in_block = code.split("/*", 1)[0], "*/" not in code.split("/*", 1)[1]
        code = code.split("//", 1)[0].rstrip()
        word = code.strip().split("(")[0].split()
        first = word[0] if word else ""
        if first in ("`ifndef", "`ifdef") and skip_depth:
            skip_depth += 1
        elif first == "`ifndef" and "SYNTHESIS" in code:
            skip_depth = 1
        elif first == "`endif" and skip_depth:
            skip_depth -= 1
        if skip_depth or not code.strip() or first.startswith("`"):
            continue
        if first == "typedef" or in_typedef:
            in_typedef = not re.search(r"}\s*\w+\s*;", code) and not (first == "typedef" and code.endswith(";"))
            continue
        text = code.strip()
        if re.match(r"(assert|assume|cover|property|sequence)\b", text) or in_assert:
            in_assert = not (text.endswith(";") and not text.startswith(("property", "sequence"))
                             or re.match(r"end(property|sequence)", text))
            continue
        if (first in DECL or first.startswith(("$", ".", ")")) or text in ("end", "begin", "else")
                or re.match(r"else\s+\$", text)
                or re.match(r"(end\s+)?else\s+begin|end$|for\s*\(|always", text)
                or re.search(r"begin\s*:\s*g_", text) or re.match(r"if\s*\(\s*!\s*rst_n\s*\)", text)
                or (first not in STMT and re.match(r"\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+", text))):
            continue

        # Find the expression the fault may touch
        offset, is_if, control = 0, False, False
        body = re.match(r"((?:end\s+)?(?:else\s+)?if\s*\()", text)
        label = re.match(r"([\w:']+(?:\s*,\s*[\w:']+)*\s*:(?!:)\s*)", text)
        if body:
            depth, start, end = 1, body.end(), None
            for index in range(body.end(), len(text)):
                depth += {"(": 1, ")": -1}.get(text[index], 0)
                if depth == 0:
                    end = index
                    break
            offset, region, is_if, control = start, text[start:end], end is not None, True
        else:
            if label and first not in STMT:
                offset, control = label.end(), True
            offset += len(re.match(r"(?:end\s+)?(?:else\s+)?", text[offset:]).group(0))
            assign = ASSIGN.match(text[offset:])
            if assign:
                target = assign.group(1)
                offset += assign.end()
                parts = re.split(r"[^A-Za-z]+", re.sub(r"\[.*?\]", "", target).lower())
                control = control or any(part == word or (len(word) > 3 and part.endswith(word))
                                         for part in parts for word in CONTROL)
            region = text[offset:]
            control = control or bool(re.search(r"==|!=|<=|>=|(?<![<])<(?![<=])|(?<![>\-])>(?![>=])", masked(region)))
        choices = faults(region, is_if)
        if not choices:
            continue
        fault, start, end, new = choices[number % len(choices)]
        lead = len(line) - len(line.lstrip())
        old = line.strip()
        pos = line.index(text) - lead + offset
        mutated = old[:pos + start] + new + old[pos + end:]
        kind = "control" if control else "data"
        test = name if name in ("band_sqrt", "leg_lane") else unit
        print("\t".join([path, str(number), unit, kind, fault, old, mutated, test, name]))
EOF

# Keep only the lines added or changed since the given commit
if [ -n "$since" ]; then
  git diff -U0 --no-color --no-ext-diff "$since" -- "${files[@]}" | awk '
    /^\+\+\+ / { file = substr($2, 3) }
    /^@@ / {
      split(substr($3, 2), range, ",")
      count = (range[2] == "") ? 1 : range[2]
      for (line = range[1]; line < range[1] + count; line++) print file "\t" line
    }' >"$candidates.changed"
  awk -F'\t' 'NR == FNR { changed[$1 FS $2] = 1; next } ($1 FS $2) in changed' \
    "$candidates.changed" "$candidates" >"$candidates.new"
  rm -f "$candidates.changed"
  mv "$candidates.new" "$candidates"
fi

# Leave out lines already drawn
if [ -f "$table" ]; then
  if [ "$add" -eq 0 ]; then
    echo "draw: $table exists, so only --add N may append rows" >&2
    exit 1
  fi
  # A row's line may have moved since its draw, so its old text counts as drawn too
  awk -F'\t' 'NR == FNR { if ($1 !~ /^#|^id$/) { seen[$2 FS $3] = 1; seen[$2 FS $7] = 1 }; next }
              !(($1 FS $2) in seen) && !(($1 FS $6) in seen)' "$table" "$candidates" >"$candidates.new"
  mv "$candidates.new" "$candidates"
  draw=$(grep -c '^# draw ' "$table")
  draw=$((draw + 1))
  # Number after the highest id, because rows whose line is gone leave the table
  next_id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
  per_kind=$((add / 2))
else
  draw=1
  next_id=0
  per_kind=15
fi
echo "draw $draw: $(grep -c $'\tcontrol\t' "$candidates") control and" \
  "$(grep -c $'\tdata\t' "$candidates") data candidates${since:+ on lines changed since $since}"

# Draw half from each kind from a fixed random stream
picked=$(for kind in control data; do
  grep $'\t'"$kind"$'\t' "$candidates" |
    shuf -n "$per_kind" --random-source=<(yes "merenguix-ptr mutants draw $draw $kind")
done | sort -t $'\t' -k1,1 -k2,2n)

# Write the table
mkdir -p "$(dirname "$table")"
if [ "$draw" -eq 1 ]; then
  {
    echo "# Mutants: deliberate test bugs, one-line faults planted to test the tests."
    echo "# Each is applied only to a copy of rtl/ under build/mut/, never to the design."
    echo "# Drawn by scripts/draw_mutants.sh, run by scripts/run_mutants.sh."
    printf 'id\tfile\tline\tunit\tkind\tfault\told\tnew\ttest\n'
  } >"$table"
fi
echo "# draw $draw: $(wc -l <<<"$picked") rows${since:+ on lines changed since $since}" >>"$table"
while IFS=$'\t' read -r file line unit kind fault old new test name; do
  next_id=$((next_id + 1))
  test=${unit_test[$test]}
  [ "$draw" -ge 4 ] && test=${file_test[$name]:-$test}
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$unit" \
    "$kind" "$fault" "$old" "$new" "$test" >>"$table"
done <<<"$picked"
echo "draw $draw: wrote $(wc -l <<<"$picked") rows to $table"
