#!/usr/bin/env python3
"""Draw RTL lines for mutation testing and pick one fault for each."""

import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")

# File list of each block. A unit file belongs to the home node when its name
# starts with atc_hn, and to the slice otherwise.
FILE_LISTS = {"slice": "rtl/atc_slc.f", "hn": "rtl/atc_hn.f"}
COLUMNS = ["id", "kind", "file", "line", "operator", "old", "new", "test", "seed", "state", "note"]

# Test that should catch a fault in each unit file
UNIT_TEST = {
    "atc_secded_enc.v": "errors",
    "atc_secded_dec.v": "errors",
    "atc_fe_order.v": "random_multi.few_ids",
    "atc_fe_classq.v": "random_multi",
    "atc_fe_arb.v": "random_multi",
    "atc_frontend.v": "random_multi",
    "atc_repl.v": "lru_exact",
    "atc_tagpipe.v": "lru_exact",
    "atc_mshr_entry.v": "random_multi",
    "atc_mshr.v": "random_multi",
    "atc_dwq.v": "random_multi",
    "atc_data.v": "random_multi",
    "atc_wbb.v": "random_multi.hot_lines",
    "atc_memif.v": "random_multi",
    "atc_resp.v": "random_multi.few_ids",
    "atc_regs.v": "regs",
    "atc_fe_hold.v": "random_multi.room_ignored",
    "atc_fe_quota.v": "room_tracker_quota",
    "atc_regs_quota.v": "regs_limits",
    "atc_regs_counters.v": "counters_random",
    "atc_replay.v": "replay_release_park",
    "atc_tag_decide.v": "lru_exact",
    "atc_learn_sampler.v": "policy_exact.pdp",
    "atc_learn_hist.v": "policy_exact.pdp",
    "atc_learn.v": "policy_exact.pdp",
    "atc_maint.v": "maint_range",
    "atc_hn_intake.v": "hn_errors_request",
    "atc_hn_tracker.v": "hn_random.few_lines",
    "atc_hn_decide.v": "hn_decision_table",
    "atc_hn_pipe.v": "hn_decision_table",
    "atc_hn_bib.v": "hn_random.few_lines",
    "atc_hn_snoop.v": "hn_random.few_lines",
    "atc_hn_memif.v": "hn_random.few_lines",
    "atc_hn_cmp.v": "hn_random.few_lines",
    "atc_hn_dbuf.v": "hn_random.few_lines",
    "atc_hn_regs.v": "hn_errors_request",
    "atc_hn_regs_counters.v": "hn_smoke",
    "atc_hn_issue.v": "hn_random.few_lines",
    "atc_hn_resv.v": "hn_bounded_wait.set",
}

SKIPPED_FILES = re.compile(r"atc_ram_\w+\.v|atc_slc\.v|atc_hn\.v")

SKIPPED_LINES = re.compile(
    r"^\s*(input|output|inout|localparam|parameter|module|endmodule|integer|genvar|"
    r"function|endfunction|task|endtask|always|`)\b|^\s*for\s*\(|rst_n")
DECLARATION = re.compile(r"^\s*(wire|reg)\b")

CONTROL_NAME = re.compile(
    r"valid|ready|state|count|cnt|ptr|busy|pend|full|empty|grant|credit|head|tail|"
    r"stall|alloc|free|fire|hit|miss|done|wait|ack|last|req|_en$|^en_|sel|ok$|kill|"
    r"retry|replay|turn|prio|quota|need|idle|block|hold|pop|push|commit|clear|flag|err|"
    r"wake|take|issue|start|stop|onehot", re.I)
DATA_NAME = re.compile(r"data|syndrome|check|code|addr|tag|strb|^line_next$|bytes", re.I)
LVALUE = r"[A-Za-z_]\w*(?:\[[^\]]*\])*"
ASSIGN_LHS = re.compile(r"^\s*(?:assign\s+)?(?:[\w']+(?:\s*,\s*[\w']+)*\s*:\s*)?(" + LVALUE + r")\s*<?=[^=]")
PORT_LHS = re.compile(r"^\s*\.(\w+)\s*\(")
DECLARED = re.compile(r"^\s*(?:input|output|inout)?\s*(?:wire|reg)\s*(\[[^\]]*\])?\s*(\w+)\s*(\[)?")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(if|case[zx]?)\s*\(")

SIMPLE_TERM = r"(?:[~!]?[A-Za-z_]\w*(?:\[[^\[\]]*\])*|\([^()]*\))"


def swap(pairs):
    return lambda match: pairs[match.group(1)]


def bracket_depth(code):
    depth = []
    level = 0
    for char in code:
        if char == "[":
            level += 1
        depth.append(level)
        if char == "]":
            level -= 1
    return depth


def replication_count(code, pos):
    """Whether a position lies in the count of a replication, as in {(W - 1) {1'b0}}."""
    level = 0
    for index in range(pos - 1, -1, -1):
        if code[index] == ")":
            level += 1
        elif code[index] == "(":
            if level == 0:
                return code[:index].rstrip().endswith("{")
            level -= 1
    return False


def paren_open_before(code, pos):
    return code[:pos].count("(") > code[:pos].count(")")


def is_comparison(code, pos):
    """A '<=' compares only after an assignment or inside parentheses."""
    return "=" in code[:pos].replace("==", "").replace("!=", "") or paren_open_before(code, pos)


def bit_index(match):
    value = int(match.group(1))
    return "[%d]" % (value + 1 if value == 0 else value - 1)


def drop_term(_match):
    return ""


# Fixed list of fault operators: name, pattern, replacement of the match
OPERATORS = [
    ("eq-ne", r"(?<=\s)(==|!=)(?=\s)", swap({"==": "!=", "!=": "=="})),
    ("logic-and-or", r"(?<=\s)(&&|\|\|)(?=\s)", swap({"&&": "||", "||": "&&"})),
    ("bit-and-or", r"(?<=\s)(&|\|)(?=\s)", swap({"&": "|", "|": "&"})),
    ("inc-dec", r"(?<=\s)([+-])(?=\s+(?:\d*'[bdh])?1\b)", swap({"+": "-", "-": "+"})),
    ("bit-index", r"(?<=[\w\]])\[(\d+)\]", bit_index),
    ("const-flip", r"(1'b[01])", swap({"1'b0": "1'b1", "1'b1": "1'b0"})),
    ("drop-or-term",
     r"\s(?:\|\||\|)\s+" + SIMPLE_TERM + r"(?=\s*(?:\)|;|,|\||\?|:|$))", drop_term),
    ("lt-le", r"(?<=\s)(<=|<|>=|>)(?=\s)", swap({"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("drop-not", r"(?<![\w)\]'])([!~])(?=[A-Za-z_(])", drop_term),
]


def split_comment(text):
    code, sep, comment = text.partition("//")
    return code, sep + comment


def mutations(code):
    """Every (operator, new code) that one fault of the list makes of a line."""
    found = []
    depth = bracket_depth(code)
    for name, pattern, replace in OPERATORS:
        for match in re.finditer(pattern, code):
            start, end = match.span()
            if name == "inc-dec" and (depth[start] or replication_count(code, start)):
                continue
            if name == "lt-le" and match.group(1) == "<=" and not is_comparison(code, start):
                continue
            if name == "bit-and-or" and code[start - 1:start + 2].strip() in ("&&", "||"):
                continue
            new = code[:start] + replace(match) + code[end:]
            if new != code:
                found.append((name, new))
    return found


def one_bit(lhs, widths):
    """Whether an assignment target is a single bit: a scalar, or one bit of a vector."""
    name = re.match(r"\w+", lhs).group(0)
    if name not in widths:
        return False
    packed, unpacked = widths[name]
    selects = re.findall(r"\[([^\]]*)\]", lhs)
    if unpacked:
        selects = selects[1:]
    if not packed:
        return not selects
    return len(selects) == 1 and ":" not in selects[0]


def candidates(path):
    """Lines of one file that a fault applies to, each tagged control or datapath."""
    rows = []
    in_block = False
    statement_lhs = None
    reset_depth = 0
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    widths = {}
    for text in lines:
        match = DECLARED.match(text)
        if match:
            widths[match.group(2)] = (bool(match.group(1)), bool(match.group(3)))
    for number, text in enumerate(lines, 1):
        if in_block:
            if "*/" in text:
                in_block = False
            continue
        if text.strip().startswith("/*") and "*/" not in text:
            in_block = True
            continue
        code, _ = split_comment(re.sub(r"/\*.*?\*/", "", text))
        if not code.strip():
            continue

        # Reset branches are left out: every test starts with a reset
        if reset_depth:
            reset_depth -= len(re.findall(r"\bend\b", code))
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", code))
            else:
                reset_depth = 0
            continue
        if re.search(r"if\s*\(\s*!rst_n\s*\)\s*begin", code):
            reset_depth = 1
            continue

        lhs = None
        match = ASSIGN_LHS.match(code) or PORT_LHS.match(code)
        if match:
            lhs = match.group(1)
            statement_lhs = lhs
        elif statement_lhs and not CONDITION.match(code):
            lhs = statement_lhs
        if code.rstrip().endswith(";") or code.strip() in ("begin", "end"):
            statement_lhs = None

        if SKIPPED_LINES.search(code) or (DECLARATION.match(code) and "=" not in code):
            continue
        options = mutations(code)
        if not options:
            continue
        name = re.match(r"\w+", lhs).group(0) if lhs else ""
        counter = re.search(r"(\w+)_next\b.*=\s*\1_reg\s*[+-]", code)
        control = bool(CONDITION.match(code) or counter) or bool(
            name and not DATA_NAME.search(name) and
            (CONTROL_NAME.search(name) or one_bit(lhs, widths)))
        rows.append((path, number, "control" if control else "datapath", text))
    return rows


def seeded_bytes(seed, size=1 << 20):
    block = b""
    counter = 0
    while len(block) < size:
        block += hashlib.sha256(("%s:%d" % (seed, counter)).encode()).digest()
        counter += 1
    return block


def shuffled(keys, seed):
    """Order the keys with shuf, fed a byte stream fixed by the seed."""
    with tempfile.NamedTemporaryFile(delete=False) as source:
        source.write(seeded_bytes(seed))
    try:
        result = subprocess.run(["shuf", "--random-source=" + source.name],
                                input="\n".join(keys) + "\n", capture_output=True,
                                text=True, check=True)
    finally:
        os.unlink(source.name)
    return [line for line in result.stdout.split("\n") if line]


def pick(options, seed, key):
    digest = hashlib.sha256(("%s:%s" % (seed, key)).encode()).hexdigest()
    return options[int(digest, 16) % len(options)]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar=None, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def block_of(path):
    return "hn" if os.path.basename(path).startswith("atc_hn") else "slice"


def unit_files(block):
    """Unit files of a block. Units that the home node shares with the slice,
    such as the SECDED coders, are drawn with the slice."""
    files = []
    with open(os.path.join(ROOT, FILE_LISTS[block])) as handle:
        for raw in handle:
            word = raw.strip()
            name = os.path.basename(word)
            if word.endswith(".v") and not SKIPPED_FILES.search(name) and block_of(word) == block:
                files.append(word)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="20261220")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--add", action="store_true",
                        help="append rows to an existing table (needs a new seed)")
    parser.add_argument("--list", action="store_true", help="print the candidate pools only")
    parser.add_argument("--block", choices=sorted(FILE_LISTS), default="slice",
                        help="block whose unit files are drawn from")
    parser.add_argument("--files", nargs="+", default=[],
                        help="draw only from these unit files (names without folder)")
    opts = parser.parse_args()

    table = read_table()
    if table and not opts.add:
        sys.exit("mutants.tsv exists: lines are drawn once, use --add with a new seed")
    if any(row["seed"] == opts.seed for row in table):
        sys.exit("seed %s was drawn before" % opts.seed)

    pools = {"control": {}, "datapath": {}}
    for path in unit_files(opts.block):
        name = os.path.basename(path)
        if opts.files and name not in opts.files:
            continue
        if name not in UNIT_TEST:
            sys.exit("no test named for %s" % name)
        for file, number, kind, text in candidates(path):
            pools[kind]["%s:%d" % (file, number)] = text
    missing = set(opts.files) - {os.path.basename(path) for path in unit_files(opts.block)}
    if missing:
        sys.exit("not unit files of %s: %s" % (FILE_LISTS[opts.block], ", ".join(sorted(missing))))
    if opts.list:
        for kind, pool in pools.items():
            print("%s: %d lines" % (kind, len(pool)))
        return 0

    taken = {(row["file"], row["old"]) for row in table}
    next_id = 1 + max([int(row["id"][1:]) for row in table] or [0])
    for kind, wanted in (("control", opts.control), ("datapath", opts.datapath)):
        count = 0
        for key in shuffled(sorted(pools[kind]), "%s-%s" % (opts.seed, kind)):
            if count == wanted:
                break
            path, number = key.rsplit(":", 1)
            text = pools[kind][key]
            old = text.strip()
            if (path, old) in taken:
                continue
            indent = text[:len(text) - len(text.lstrip())]
            code, comment = split_comment(text)
            operator, new_code = pick(mutations(code), opts.seed, key)
            new = (new_code + comment).strip()
            table.append({
                "id": "m%02d" % next_id,
                "kind": kind,
                "file": path,
                "line": number,
                "operator": operator,
                "old": old,
                "new": new,
                "test": UNIT_TEST[os.path.basename(path)],
                "seed": opts.seed,
                "state": "drawn",
                "note": "",
            })
            assert indent + new != text
            taken.add((path, old))
            next_id += 1
            count += 1
        if count < wanted:
            sys.exit("only %d %s lines left to draw" % (count, kind))

    write_table(table)
    print("%d rows in %s" % (len(table), os.path.relpath(TABLE, ROOT)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
