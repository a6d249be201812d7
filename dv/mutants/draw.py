#!/usr/bin/env python3
# Draw RTL lines for mutation and add them to the mutant table.
import argparse
import hashlib
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "old", "new"]

# unit, files and the bench target of each build ("rabin", "gear")
UNITS = [
    ("ingress", ["rtl/ingress/sd_ingress.v", "rtl/ingress/sd_issue.v", "rtl/ingress/sd_context.v"],
     {"rabin": "unit-ingress-rabin", "gear": "unit-ingress-gear"}),
    ("loop", ["rtl/loop/sd_loop.v", "rtl/loop/sd_loop_stage.v", "rtl/loop/sd_rabin_step.v",
              "rtl/loop/sd_gear_step.v"],
     {"rabin": "unit-loop-rabin", "gear": "unit-loop-gear"}),
    ("staging", ["rtl/staging/sd_staging.v", "rtl/staging/sd_dispatch.v",
                 "rtl/staging/sd_block_builder.v", "rtl/staging/sd_tag_pool.v"],
     {"rabin": "unit-staging"}),
    ("sha", ["rtl/sha/sd_sha_bank.v", "rtl/sha/sd_sha_engine.v", "rtl/sha/sd_sha_slot.v"],
     {"rabin": "unit-sha"}),
    ("index", ["rtl/index/sd_index.v", "rtl/index/sd_index_free.v", "rtl/index/sd_index_match.v",
               "rtl/index/sd_index_post.v", "rtl/index/sd_index_probe.v", "rtl/index/sd_index_rd.v",
               "rtl/index/sd_index_rr.v", "rtl/index/sd_index_wb.v", "rtl/index/sd_index_wr.v"],
     {"rabin": "unit-index"}),
    ("record", ["rtl/record/sd_record.v", "rtl/record/sd_record_table.v"],
     {"rabin": "unit-record"}),
    ("regs", ["rtl/record/sd_regs.v", "rtl/record/sd_regs_counter.v"],
     {"rabin": "unit-regs-rabin", "gear": "unit-regs-gear"}),
]
# The delta engine has a table of its own. Its units other than the match unit
# have no bench of their own, so their mutants run the top-level suite.
DELTA_TABLE = "dv/mutants/delta_mutants.tsv"
DELTA_UNITS = [
    ("delta_ingress", ["rtl/delta/sd_delta_ingress.v"], {"rabin": "delta-suite"}),
    ("delta_anchor", ["rtl/delta/sd_delta_anchor.v"], {"rabin": "delta-suite"}),
    ("delta_sketch", ["rtl/delta/sd_delta_sketch.v"], {"rabin": "delta-suite"}),
    ("delta_table", ["rtl/delta/sd_delta_table.v"], {"rabin": "delta-suite"}),
    ("delta_store", ["rtl/delta/sd_delta_store.v"], {"rabin": "delta-suite"}),
    ("delta_match", ["rtl/delta/sd_delta_match.v"], {"rabin": "unit-delta-match"}),
    ("delta_emit", ["rtl/delta/sd_delta_emit.v"], {"rabin": "delta-suite"}),
    ("delta_result", ["rtl/delta/sd_delta_result.v"], {"rabin": "delta-suite"}),
    ("delta_regs", ["rtl/delta/sd_delta_regs.v"], {"rabin": "delta-suite"}),
]
ONLY_BUILD = {"rtl/loop/sd_rabin_step.v": "rabin", "rtl/loop/sd_gear_step.v": "gear"}

SKIP_FIRST = {
    "module", "endmodule", "input", "output", "inout", "reg", "integer", "genvar", "localparam",
    "parameter", "function", "endfunction", "task", "endtask", "generate", "endgenerate", "begin",
    "end", "endcase", "always", "initial", "for", "else", ")", ");", "(*",
}
CONTROL_WORDS = {
    "state", "valid", "ready", "en", "enable", "we", "re", "ren", "wen", "cnt", "count", "ptr",
    "full", "empty", "busy", "stall", "grant", "req", "ack", "last", "abort", "done", "sel", "pick",
    "hit", "room", "hold", "pend", "pending", "idle", "final", "gap", "credit", "level", "fire",
    "push", "pop", "clear", "start", "drop", "wait", "kill", "take", "release", "first", "eligible",
    "request", "priority", "owner", "match", "step", "turn", "round", "phase", "error", "irq",
    "occupancy", "load", "shift", "retire", "mask", "select", "head", "tail", "pointer"}
DATA_WORDS = {"data", "hash", "digest", "word", "constant", "addr", "offset", "locator", "len",
              "length", "value", "wdata", "rdata", "sum", "pair"}

TOKEN = re.compile(r"""
    (?P<sized>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<number>\d[\d_]*)
  | (?P<name>[A-Za-z_][A-Za-z0-9_$]*|\$[A-Za-z_]+|`[A-Za-z_]+)
  | (?P<op><<<|>>>|===|!==|<=|>=|==|!=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|\*\*|[-+*/%&|^~!<>=?:;,.#@(){}\[\]])
""", re.X)
BINARY = {"||": 1, "&&": 2, "|": 3, "^": 4, "^~": 4, "~^": 4, "&": 5, "==": 6, "!=": 6,
          "===": 6, "!==": 6, "<": 7, "<=": 7, ">": 7, ">=": 7, "<<": 8, ">>": 8, "<<<": 8,
          ">>>": 8, "+": 9, "-": 9, "*": 10, "/": 10, "%": 10}
DROPPABLE = {"&", "|", "^", "+", "-", "&&", "||"}
OPEN = {"(": ")", "[": "]", "{": "}"}


def tokens(code):
    return [(m.lastgroup, m.group(), m.start(), m.end()) for m in TOKEN.finditer(code)]


def operand_end(toks, i):
    """Index after the primary starting at toks[i], or None."""
    while i < len(toks) and toks[i][1] in ("~", "!", "-", "&", "|", "^"):
        i += 1
    if i >= len(toks):
        return None
    kind, text = toks[i][0], toks[i][1]
    if text in ("(", "{"):
        i = close(toks, i)
    elif kind in ("name", "number", "sized"):
        i += 1
        if i < len(toks) and toks[i][1] == "(" and kind == "name":
            i = close(toks, i)
    else:
        return None
    while i is not None and i < len(toks) and toks[i][1] == "[":
        i = close(toks, i)
    return i


def close(toks, i):
    depth = 0
    for j in range(i, len(toks)):
        if toks[j][1] in OPEN:
            depth += 1
        elif toks[j][1] in (")", "]", "}"):
            depth -= 1
            if depth == 0:
                return j + 1
    return None


def is_operand_end(tok):
    return tok[0] in ("name", "number", "sized") or tok[1] in (")", "]", "}")


def step_sized(text):
    m = re.match(r"(\d*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$", text)
    if not m:
        return None
    width = int(m.group(1)) if m.group(1) else 32
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[m.group(3).lower()]
    value = int(m.group(4).replace("_", ""), base)
    value = value + 1 if value + 1 < (1 << width) else value - 1
    digits = {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:x}"}[base].format(value)
    digits = digits.zfill(len(m.group(4).replace("_", "")))
    return f"{m.group(1)}'{m.group(2)}{m.group(3)}{digits}"


def statement(code):
    """Return the tokens and (kind, value start, value stop, target span, operator)."""
    toks = tokens(code)
    words = [t[1] for t in toks]
    i = 0
    while i < len(toks) and words[i] in ("end", "else"):
        i += 1
    if i < len(toks) and words[i] in ("if", "case"):
        end = close(toks, i + 1)
        if end is None:
            return toks, None
        return toks, ("cond", i + 2, end - 1, None, words[i])
    # optional case label
    depth = 0
    for j in range(i, len(toks)):
        if words[j] in OPEN:
            depth += 1
        elif words[j] in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and words[j] == ":":
            i = j + 1
            break
        elif depth == 0 and words[j] in ("<=", "=", "?"):
            break
    if i < len(toks) and words[i] == "assign":
        i += 1
    if i < len(toks) and words[i] == "wire":
        while i < len(toks) and words[i] != "=":
            i += 1
        i -= 1
    depth = 0
    for j in range(i, len(toks)):
        if words[j] in OPEN:
            depth += 1
        elif words[j] in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and words[j] in ("<=", "="):
            if words[-1] != ";":
                return toks, None
            return toks, ("assign", j + 1, len(toks) - 1, (i, j), words[j])
    return toks, None


def sites(code, reset_values):
    toks, stmt = statement(code)
    if stmt is None:
        return []
    kind, start, stop, lhs, word = stmt
    found = []

    def replace(a, b, text, operator):
        new = code[:toks[a][2]] + text + code[toks[b - 1][3]:]
        if new != code:
            found.append((operator, new))

    if kind == "cond" and word == "if":
        replace(start, stop, "!(" + code[toks[start][2]:toks[stop - 1][3]] + ")", "invert")
    if kind == "assign" and word == "<=":
        target = code[toks[lhs[0]][2]:toks[lhs[1] - 1][3]]
        value = reset_values.get(target)
        if value is not None:
            replace(start, stop, value, "reset_value")

    # bit select index, on either side
    first = lhs[0] if lhs else start
    for k in range(first + 1, stop - 1):
        if toks[k][1] == "[" and toks[k + 1][0] == "number" and toks[k + 2][1] == "]" \
                and is_operand_end(toks[k - 1]):
            index = int(toks[k + 1][1].replace("_", ""))
            replace(k + 1, k + 2, str(index - 1 if index > 0 else index + 1), "bit_index")

    bracket = 0
    for k in range(start, stop):
        text = toks[k][1]
        if text == "[":
            bracket += 1
        elif text == "]":
            bracket -= 1
        binary = k > start and is_operand_end(toks[k - 1])
        if text in ("&&", "||"):
            replace(k, k + 1, "||" if text == "&&" else "&&", "and_or")
        if text in ("==", "!="):
            replace(k, k + 1, "!=" if text == "==" else "==", "eq_ne")
        if text in ("<", "<=", ">", ">=") and binary:
            replace(k, k + 1, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text], "relational")
        if bracket == 0 and toks[k][0] == "sized" and step_sized(text):
            replace(k, k + 1, step_sized(text), "constant")
        if bracket == 0 and toks[k][0] == "number" and not (k + 1 < stop and toks[k + 1][1] == "{"):
            replace(k, k + 1, str(int(text.replace("_", "")) + 1), "constant")
        if bracket == 0 and text in DROPPABLE and binary:
            end = operand_end(toks, k + 1)
            if end is not None and end <= stop:
                after = toks[end][1] if end < stop else ";"
                if BINARY.get(after, 0) <= BINARY[text]:
                    found.append(("drop_term", code[:toks[k][2]].rstrip() + code[toks[end - 1][3]:]))
        if text == "?":
            colon = mux_colon(toks, k, stop)
            if colon is not None:
                tail = mux_end(toks, colon, stop)
                a = code[toks[k + 1][2]:toks[colon - 1][3]]
                b = code[toks[colon + 1][2]:toks[tail - 1][3]]
                replace(k + 1, tail, b + " : " + a, "mux_swap")
    return found


def mux_colon(toks, k, stop):
    depth = nest = 0
    for j in range(k + 1, stop):
        text = toks[j][1]
        if text in OPEN:
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            if depth < 0:
                return None
        elif depth == 0 and text == "?":
            nest += 1
        elif depth == 0 and text == ":":
            if nest == 0:
                return j
            nest -= 1
    return None


def mux_end(toks, colon, stop):
    depth = nest = 0
    for j in range(colon + 1, stop):
        text = toks[j][1]
        if text in OPEN:
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            if depth < 0:
                return j
        elif depth == 0 and text == ",":
            return j
        elif depth == 0 and text == "?":
            nest += 1
        elif depth == 0 and text == ":":
            if nest == 0:
                return j
            nest -= 1
    return stop


def strip_comment(line, in_block):
    code = ""
    i = 0
    while i < len(line):
        if in_block:
            end = line.find("*/", i)
            if end < 0:
                return code, True
            in_block, i = False, end + 2
        elif line.startswith("/*", i):
            in_block, i = True, i + 2
        elif line.startswith("//", i):
            break
        else:
            code += line[i]
            i += 1
    return code.strip(), in_block


def candidates(path):
    """Yield (line number, text, build or None, sites, is control) for one file."""
    lines = open(path).read().split("\n")
    codes = []
    in_block = False
    for line in lines:
        code, in_block = strip_comment(line, in_block)
        codes.append(code)

    # Reset branches are left out of the draw. Most of them clear data flops
    # that no valid bit lets through, so a fault there cannot be seen at the
    # ports. Their values are kept for the reset_value operator.
    in_reset = [False] * len(lines)
    reset_values = {}
    reset_depth = None
    depth = 0
    for n, code in enumerate(codes):
        if re.match(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin$", code):
            reset_depth = depth
        if reset_depth is not None:
            in_reset[n] = True
            m = re.match(r"(.+?)\s*<=\s*(.+);$", code)
            if m:
                reset_values.setdefault(m.group(1), m.group(2))
        for word in re.findall(r"\b(begin|end)\b", code):
            depth += 1 if word == "begin" else -1
            if reset_depth is not None and depth == reset_depth:
                reset_depth = None

    # candidate lines with the build that compiles them
    build_stack = []
    port_list = True
    previous = ";"
    for n, code in enumerate(codes):
        line = lines[n].strip()
        m = re.match(r"`(ifdef|ifndef|else|endif)\s*(\w*)", code)
        if m:
            if m.group(1) in ("ifdef", "ifndef"):
                gear = (m.group(2) == "SD_BUILD_GEAR") == (m.group(1) == "ifdef")
                build_stack.append(("gear" if gear else "rabin") if "SD_BUILD" in m.group(2) else None)
            elif m.group(1) == "else" and build_stack and build_stack[-1]:
                build_stack[-1] = "rabin" if build_stack[-1] == "gear" else "gear"
            elif m.group(1) == "endif" and build_stack:
                build_stack.pop()
            continue
        if not code:
            continue
        was_previous, previous = previous, code
        if port_list:
            port_list = not code.endswith(");")
            continue
        words = code.split()
        if in_reset[n] or words[0].startswith((".", "`", "(*")):
            continue
        if words[0] in SKIP_FIRST and not (words[0] in ("end", "else") and "if" in words):
            continue
        if words[0] == "wire" and "=" not in code:
            continue
        # one-line statements only, so that every fault stays on its line
        if not re.search(r"[;:]$|\bbegin$|\)$", code) or \
                not was_previous.endswith((";", "begin", "end", ":", "endcase", ")")):
            continue
        if not line.startswith(code):
            continue
        found = [(operator, new + line[len(code):]) for operator, new in sites(code, reset_values)]
        if not found:
            continue
        build = next((b for b in reversed(build_stack) if b), None)

        # class from the condition, the target name and any compare in the value
        toks, stmt = statement(code)
        if stmt[0] == "cond":
            control = True
        else:
            target = re.sub(r"\[[^\]]*\]", "", code[toks[stmt[3][0]][2]:toks[stmt[3][1] - 1][3]])
            target = " ".join(re.findall(r"[A-Za-z_]\w*", target)[-1:] if "{" not in target
                              else re.findall(r"[A-Za-z_]\w*", target))
            rhs = code[toks[stmt[1]][2]:]
            parts = set(re.split(r"[_\s]+", target.lower()))
            control = bool(parts & CONTROL_WORDS and not parts & DATA_WORDS) or \
                bool(re.search(r"==|!=|&&|\|\||!|[^<>=!]<[^<]|[^<>=!]>[^>]|>=|<=", rhs))
        yield n + 1, line, build, found, control


def seeded_source(path, key):
    with open(path, "wb") as out:
        for block in range(1 << 14):
            out.write(hashlib.sha256(f"{key}:{block}".encode()).digest())


def shuf(items, count, key, work):
    source = os.path.join(work, "random_source")
    seeded_source(source, key)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--work", default=os.path.join(os.environ.get("BUILD", "build"), "mutants"))
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("--block", choices=("top", "delta"), default="top")
    args = parser.parse_args()
    table_path, units = (TABLE, UNITS) if args.block == "top" else (DELTA_TABLE, DELTA_UNITS)
    os.makedirs(args.work, exist_ok=True)

    rows = []
    if os.path.exists(table_path):
        with open(table_path) as table:
            rows = [line.rstrip("\n").split("\t") for line in table][1:]
    taken = {(row[3], re.sub(r"\s+", "", row[7])) for row in rows}

    pool = {"control": [], "data": []}
    info = {}
    for unit, files, tests in units:
        for path in files:
            for number, text, build, found, control in candidates(path):
                if (path, re.sub(r"\s+", "", text)) in taken:
                    continue
                build = ONLY_BUILD.get(path, build) or "rabin"
                key = f"{path}:{number}"
                info[key] = (unit, text, tests.get(build, tests["rabin"]), found)
                pool["control" if control else "data"].append(key)
    print(f"pool: {len(pool['control'])} control lines, {len(pool['data'])} data lines")

    prefix = "m" if args.block == "top" else "d"
    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1
    added = []
    for klass, count in (("control", args.count - args.count // 2), ("data", args.count // 2)):
        for key in shuf(pool[klass], count, f"stord-mutants-{args.seed}-{klass}", args.work):
            unit, text, test, found = info[key]
            choices = [f"{i}" for i in range(len(found))]
            pick = int(shuf(choices, 1, f"stord-mutants-{args.seed}-{key}", args.work)[0])
            operator, new = found[pick]
            path, number = key.split(":")
            added.append([f"{prefix}{next_id:02d}", unit, klass, path, number, operator, test, text, new])
            next_id += 1

    for row in added:
        print("\t".join(row))
    if args.dry_run:
        return
    write_header = not os.path.exists(table_path)
    with open(table_path, "a") as table:
        if write_header:
            table.write("\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {table_path}")


if __name__ == "__main__":
    sys.exit(main())
