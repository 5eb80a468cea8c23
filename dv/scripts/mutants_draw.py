#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing.

The candidate lines of the unit RTL are listed, split into control and
datapath lines, and shuffled with GNU shuf.  The random bytes shuf reads are
derived from a fixed string, so a draw can be repeated from the same RTL
without a committed seed file.  The draw string is recorded in the table.

The first draw writes dv/mutants/mutants.tsv.  A later draw (--add) only
appends rows on lines not drawn before; existing rows are never changed.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
AREAS = ["rtl/dfe", "rtl/acq", "rtl/track", "rtl/host"]
COLUMNS = ["id", "file", "line", "old", "new", "kind", "unit", "test", "status", "choice"]
DRAW_STRING = "bulrush-gps mutants draw {draw} {kind}"

# Unit and unit test of each RTL file, by file name prefix (first match wins)
UNITS = [
    ("bul_dfe", "dfe"),
    ("bul_acq_resampler", "acq_resampler"),
    ("bul_capture_buffer", "capture_buffer"),
    ("bul_fft", "fft"),
    ("bul_nca", "nca"),
    ("bul_search_scheduler", "search_scheduler"),
    ("bul_search_leak_", "search_scheduler"),
    ("bul_search_power_scale", "search_scheduler"),
    ("bul_search_", "search_datapath"),
    ("bul_ca_gen", "corr_lane"),
    ("bul_corr_lane", "corr_lane"),
    ("bul_loop_", "loop_processor"),
    ("bul_time_base", "time_base"),
    ("bul_host_", "host_if"),
]

# Lines that hold no logic a one-line fault can change
SKIP_START = re.compile(
    r"^(module|endmodule|import|export|package|endpackage|input|output|inout|"
    r"logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|"
    r"automatic|function|endfunction|task|endtask|generate|endgenerate|begin|end\b(?!\s+else\s+if)|"
    r"endcase|default\s*:\s*;|always_ff|always_comb|always_latch|always\b|"
    r"initial|final|`|assert|assume|cover|property|endproperty|sequence|"
    r"endsequence|for\s*\(|\.|\)|\(|#|\[|\]|;)"
)
DECLARATION = re.compile(
    r"^(localparam|parameter|logic|wire|typedef|int|integer|bit|automatic)\b"
)
SIGNAL_TYPES = re.compile(r"^(\w+::)?[a-z_][a-z0-9_]*_t\s+[a-z_]")
RESET_IF = re.compile(r"^if\s*\(\s*!\s*rst_ni\s*\)")
CONTROL_WORDS = {
    "state", "valid", "ready", "ack", "req", "request", "busy", "done", "count", "cnt",
    "counter", "ptr", "pointer", "addr", "address", "full", "empty", "pending", "start",
    "stop", "enable", "en", "first", "last", "flag", "armed", "owner", "owners", "owned",
    "grant", "sel", "select", "step", "index", "idx", "level", "credit", "slot", "event",
    "take", "dump", "update", "wrap", "hit", "error", "abort", "push", "pop", "issue",
    "active", "mode", "commit", "apply", "gen", "generation", "bank", "job", "ms", "epoch",
    "mark", "pos", "block", "segment", "region", "head", "tail", "we", "stall", "hold",
    "clear", "load", "end", "fire", "go", "run", "wr", "rd", "kick", "launch", "freeze",
    "ring", "lock", "match", "free", "used", "seq", "tag", "id", "chan", "channel", "lane",
    "prn", "handoff", "accept", "grant", "retire", "drain", "flush", "stage", "held",
    "started", "boundary", "state", "cmd", "command", "ring", "window", "issued",
    "outstanding", "live", "launched", "filled", "beat", "dispatch", "opening", "closing",
}
DATA_WORDS = {
    "i", "q", "re", "im", "sum", "sums", "product", "mag", "magnitude", "sample", "samples",
    "value", "data", "acc", "accum", "x", "y", "z", "angle", "remainder", "quotient",
    "power", "twiddle", "diff", "wide", "limit", "phase", "freq", "carrier", "metric",
    "result", "threshold", "coef", "slip", "nco", "doppler", "total", "energy", "peak",
    "noise", "tap", "taps", "bins", "word", "early", "late", "prompt", "gain", "shift",
    "scale", "bits", "soft", "cos", "sin", "rounded", "trial", "divisor", "dividend",
    "rotated", "spectrum", "estimate", "correction", "discriminator",
}
CONTROL_SUFFIXES = (
    "valid", "ready", "ack", "req", "count", "cnt", "ptr", "addr", "state", "busy", "done",
    "held", "full", "empty", "pending", "started", "armed", "owned", "enable", "last", "first",
)


# Fixed operator list: name, pattern of the operator, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<=!>])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>=\-|])>(?![>=])", ">="),
    ("ge_to_gt", r">=", ">"),
    ("add_to_sub", r"(?<![+])\+(?![+:=])", "-"),
    ("sub_to_add", r"(?<![-])-(?![-:>=])", "+"),
    ("and_to_or", r"(?<![&])&(?![&=])", "|"),
    ("or_to_and", r"(?<![|])\|(?![|=\-])", "&"),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("xor_to_and", r"(?<![~])\^(?![~])", "&"),
    ("drop_not", r"(?<![!=])(!|~)(?![=&|^])", ""),
    ("invert_if", None, None),
    ("swap_bit", r"1'b[01]", None),
    ("const_plus_one", r"(?<![\w'.])(\d+'[sS]?[dD])?\d+(?![\w'.])", None),
    ("reset_value", r"(?<=<=\s)('0|'1|1'b0|1'b1)", None),
]


def unit_of(path):
    base = os.path.basename(path)
    for prefix, unit in UNITS:
        if base.startswith(prefix):
            return unit
    return None


def rtl_files():
    files = []
    for area in AREAS:
        folder = os.path.join(ROOT, area)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(area, name)
            with open(os.path.join(ROOT, path)) as handle:
                head = "".join(handle.readline() for _ in range(3)).lower()
            # Generated constant tables are checked against their generators
            if "generated by" in head:
                continue
            if name.endswith("_pkg.sv"):
                continue
            files.append(path)
    return files


def masked(text):
    """Blank out text in brackets, strings, cast widths and after //."""
    out = list(text)
    depth = 0
    i = 0
    in_string = False
    while i < len(text):
        c = text[i]
        if in_string:
            out[i] = " "
            if c == '"':
                in_string = False
        elif c == '"':
            in_string = True
            out[i] = " "
        elif text.startswith("//", i):
            for j in range(i, len(text)):
                out[j] = " "
            break
        elif c == "[":
            depth += 1
            out[i] = " "
        elif c == "]":
            depth = max(0, depth - 1)
            out[i] = " "
        elif depth > 0:
            out[i] = " "
        i += 1
    masked_text = "".join(out)
    # A parenthesised width ahead of a cast is no operator to mutate
    for match in re.finditer(r"\(([^()]*)\)'\(", masked_text):
        start, stop = match.span(1)
        masked_text = masked_text[:start] + " " * (stop - start) + masked_text[stop:]
    # So is a width named ahead of a cast
    masked_text = re.sub(r"\w+'\(", lambda m: " " * (len(m.group(0)) - 1) + "(", masked_text)
    return masked_text


def unary_position(text, pos):
    """True when the operator at pos has no left operand."""
    before = text[:pos].rstrip()
    return before == "" or before[-1] in "(=,?:{&|^~!<>+-*/%"


def applicable(code, in_reset):
    """Return the list of (operator, new line) faults for one line of code."""
    faults = []
    view = masked(code)
    for name, pattern, replacement in OPERATORS:
        if name == "invert_if":
            match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*begin|\)\s*$)", code)
            if match and not RESET_IF.match(code.split("else ")[-1].strip()):
                new = match.group(1) + "!(" + match.group(2) + ")" + match.group(3)
                faults.append((name, new))
            continue
        if name == "reset_value":
            if not in_reset:
                continue
            match = re.search(pattern, view)
            if match:
                old = match.group(0)
                swapped = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}[old]
                faults.append((name, code[: match.start()] + swapped + code[match.end():]))
            continue
        if in_reset:
            continue
        for match in re.finditer(pattern, view):
            start, stop = match.span()
            if name in ("add_to_sub", "sub_to_add", "and_to_or", "or_to_and", "xor_to_and"):
                if unary_position(view, start):
                    continue
            if name == "swap_bit":
                new_token = "1'b1" if code[start:stop] == "1'b0" else "1'b0"
            elif name == "const_plus_one":
                token = code[start:stop]
                if "'" in token:
                    width, value = token.split("'")
                    radix, digits = value[:-len(value.lstrip("sSdD"))], value.lstrip("sSdD")
                    new_token = width + "'" + radix + str(int(digits) + 1)
                    if int(digits) + 1 >= 2 ** int(width):
                        continue
                else:
                    new_token = str(int(token) + 1)
            else:
                new_token = replacement
            faults.append((name, code[:start] + new_token + code[stop:]))
            break
    return faults


def word_is_control(word):
    return word in CONTROL_WORDS or word.endswith(CONTROL_SUFFIXES)


def last_word(name):
    words = [word for word in re.split(r"[^a-z0-9]+", name.lower()) if word]
    while len(words) > 1 and words[-1] in ("d", "q", "o", "i", "n", "ni", "next"):
        words.pop()
    return words[-1] if words else ""


def is_control(code):
    """Conditions, handshakes, flags and counters are control, arithmetic is data."""
    if re.match(r"^((end\s+)?else\s+)?(if|unique\s+case|priority\s+case|case)\b", code):
        return True
    label = re.match(r"^[\w']+\s*(,\s*[\w']+\s*)*:\s*(begin)?", code)
    if label:
        code = code[label.end():].strip()
        if not code:
            return True
    target = re.match(r"^(assign\s+)?([\w.]+)(\[[^\]]*\])*\s*(<=|=)(.*)$", code)
    if target:
        word = last_word(target.group(2))
        if word in DATA_WORDS:
            return False
        if word_is_control(word):
            return True
        value = masked(target.group(5))
        if re.search(r"&&|\|\||!|==|[<>]", value):
            return True
        return not re.search(r"[-+*]|<<<|>>>", value)
    names = re.findall(r"[A-Za-z_][\w.]*", code)
    return any(word_is_control(last_word(name)) for name in names)


def candidates():
    """List every line a fault can be drawn on, with its faults and kind."""
    result = []
    for path in rtl_files():
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        in_comment = False
        in_declaration = False
        macro_depth = 0
        reset_depth = None
        depth = 0
        for number, raw in enumerate(lines, start=1):
            code = raw.strip()
            # Follow block comments and macro calls over several lines
            if in_comment:
                if "*/" in code:
                    in_comment = False
                continue
            if code.startswith("/*"):
                in_comment = "*/" not in code
                continue
            if macro_depth > 0 or code.startswith("`"):
                macro_depth += code.count("(") - code.count(")")
                macro_depth = max(macro_depth, 0)
                continue
            # Skip the rest of a declaration that spans several lines
            if in_declaration:
                in_declaration = not code.rstrip().endswith(";")
                continue
            if DECLARATION.match(code) and not code.split("//")[0].rstrip().endswith(";"):
                in_declaration = True
                continue
            opened = len(re.findall(r"\bbegin\b", code))
            closed = len(re.findall(r"\bend\b", code))
            if reset_depth is not None and depth - closed <= reset_depth:
                reset_depth = None
            in_reset = reset_depth is not None
            if RESET_IF.match(code) and opened:
                reset_depth = depth
            depth += opened - closed
            if not code or code.startswith("//") or "rst_ni" in code:
                continue
            if SKIP_START.match(code) or SIGNAL_TYPES.match(code):
                continue
            if re.search(r"\b(assert|assume|cover)\b|\$(error|fatal|display|warning)", code):
                continue
            faults = applicable(code, in_reset)
            if in_reset and not is_control(code):
                continue
            if not faults:
                continue
            kind = "control" if in_reset or is_control(code) else "data"
            result.append((path, number, code, faults, kind))
    return result


def random_source(text, size=1 << 20):
    """Write a reproducible stream of bytes derived from text."""
    handle = tempfile.NamedTemporaryFile(prefix="mutants-draw-", delete=False)
    handle.write(hashlib.shake_256(text.encode()).digest(size))
    handle.close()
    return handle.name


def shuffle(keys, text):
    source = random_source(text)
    try:
        out = subprocess.run(
            ["shuf", "--random-source=" + source],
            input="\n".join(keys) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout
    finally:
        os.unlink(source)
    return [line for line in out.split("\n") if line]


def pick_fault(path, number, code, faults):
    digest = hashlib.sha256("{}:{}:{}".format(path, number, code).encode()).hexdigest()
    return faults[int(digest, 16) % len(faults)]


def read_table():
    rows, notes = [], []
    if not os.path.exists(TABLE):
        return rows, notes
    with open(TABLE) as handle:
        for line in handle.read().split("\n"):
            if not line:
                continue
            if line.startswith("#"):
                notes.append(line)
                continue
            fields = line.split("\t")
            if fields == COLUMNS:
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="datapath lines to draw")
    parser.add_argument("--add", action="store_true", help="append a later draw to the table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    args = parser.parse_args()

    rows, notes = read_table()
    if rows and not args.add and not args.list:
        sys.exit("mutants_draw: {} exists; a later draw needs --add".format(TABLE))
    draw = 1 + sum(1 for note in notes if note.startswith("# draw "))

    print("mutants_draw: listing candidate lines")
    pool = candidates()
    taken = {(row["file"], row["line"]) for row in rows}
    by_key = {"{}:{}".format(path, number): (path, number, code, faults, kind)
              for path, number, code, faults, kind in pool
              if (path, str(number)) not in taken}
    counts = {kind: sum(1 for entry in by_key.values() if entry[4] == kind)
              for kind in ("control", "data")}
    print("mutants_draw: {} control and {} datapath candidates in {} files".format(
        counts["control"], counts["data"], len(rtl_files())))
    if args.list:
        for key, (path, number, code, faults, kind) in sorted(by_key.items()):
            print("{}\t{}\t{}\t{}".format(kind, key, code, ",".join(f[0] for f in faults)))
        return

    # Shuffle each kind with its own draw string and take the first lines
    new_rows = []
    # Number after the highest id ever used, so a removed row's id is never reused
    next_id = 1 + max([int(row["id"][1:]) for row in rows] + [0])
    draw_notes = []
    for kind, wanted in (("control", args.control), ("data", args.data)):
        keys = sorted(key for key, entry in by_key.items() if entry[4] == kind)
        text = DRAW_STRING.format(draw=draw, kind=kind)
        chosen = shuffle(keys, text)[:wanted]
        if len(chosen) < wanted:
            sys.exit("mutants_draw: only {} {} candidates".format(len(chosen), kind))
        draw_notes.append("'{}' ({} of {} lines)".format(text, wanted, len(keys)))
        for key in chosen:
            path, number, code, faults, _ = by_key[key]
            operator, new = pick_fault(path, number, code, faults)
            unit = unit_of(path)
            new_rows.append({
                "id": "M{:02d}".format(next_id),
                "file": path,
                "line": str(number),
                "old": code,
                "new": new,
                "kind": kind,
                "unit": unit,
                "test": unit,
                "status": "open",
                "choice": "unit testbench of the file, not yet compared with others",
            })
            print("mutants_draw: M{:02d} {}:{} {} ({})".format(next_id, path, number, operator, kind))
            next_id += 1

    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    if not notes:
        notes = [
            "# Deliberate test bugs for mutation testing. Each row is applied to a copy of",
            "# the repository by dv/scripts/mutants_run.sh, never to rtl/ itself.",
            "# Status: open, killed, equivalent (proof in dv/mutants/equivalence/<id>),",
            "# or waived: <reason>. Rows are only added by dv/scripts/mutants_draw.py --add.",
        ]
    notes.append("# draw {}: shuf --random-source from shake-256 of {}".format(
        draw, " and ".join(draw_notes)))
    with open(TABLE, "w") as handle:
        for note in notes:
            handle.write(note + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows + new_rows:
            handle.write("\t".join(row.get(column, "") for column in COLUMNS) + "\n")
    print("mutants_draw: wrote {} new rows to {}".format(len(new_rows), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    main()
