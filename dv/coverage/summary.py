#!/usr/bin/env python3
"""usage: summary.py MERGED_DAT INFO EXCLUSIONS MIN_PERCENT COVER_SV...

Line and branch figures of the rtl and the hits of every cover point, from a
merged verilator_coverage data file, after the exclusions."""
import collections
import os
import re
import sys

BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    try:
        handle = open(path, encoding="utf-8", errors="strict")
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    with handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage-"):
            fail(f"{path}: not a verilator_coverage data file")
        for number, text in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = {}
            for pair in match.group(1).split("\x01")[1:]:
                key, _, value = pair.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t", "h") + (("bin",) if fields.get("t") == "covergroup"
                                               else ("o",)):
                if key not in fields:
                    fail(f"{path}:{number}: point without '{key}'")
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        fail(f"{path}: no coverage points")
    return points


def span_lines(point):
    lines = {int(point["l"])}
    for part in point.get("S", "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_info_lines(path):
    """Lines per rtl file as verilator_coverage's own lcov output counts them."""
    lines = collections.defaultdict(dict)
    current = None
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    with handle:
        for text in handle:
            if text.startswith("SF:"):
                current = text[3:].strip()
            elif text.startswith("DA:") and current is not None:
                line, count = text[3:].strip().split(",")[:2]
                lines[current][int(line)] = int(count)
    return lines


def read_exclusions(path):
    rules = []
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 4 or not all(field.strip() for field in fields):
                fail(f"{path}:{number}: want file, kind, line text and reason "
                     "separated by tabs")
            file_name, kind, line_text, reason = (field.strip() for field in fields)
            if kind != "line" and not (kind.startswith("branch:")
                                       and kind[7:] in BRANCH_KINDS):
                fail(f"{path}:{number}: kind '{kind}' is neither 'line' nor "
                     "'branch:KIND'")
            rules.append((number, file_name, kind, line_text, reason))
    return rules


def find_line(path, number, file_name, line_text):
    """The line number of LINE_TEXT, or of 'AFTER >> TEXT' below AFTER."""
    try:
        with open(file_name, encoding="utf-8") as handle:
            source = [text.strip() for text in handle]
    except OSError as error:
        fail(f"{path}:{number}: cannot read {file_name}: {error}")
    start = 0
    if " >> " in line_text:
        anchor, line_text = line_text.split(" >> ", 1)
        hits = [index for index, text in enumerate(source) if text == anchor]
        if len(hits) != 1:
            fail(f"{path}:{number}: anchor '{anchor}' found {len(hits)} times "
                 f"in {file_name}")
        start = hits[0] + 1
        for index in range(start, len(source)):
            if source[index] == line_text:
                return index + 1
        fail(f"{path}:{number}: '{line_text}' not found below its anchor in "
             f"{file_name}")
    hits = [index for index, text in enumerate(source) if text == line_text]
    if len(hits) != 1:
        fail(f"{path}:{number}: '{line_text}' found {len(hits)} times in "
             f"{file_name}, give an anchor")
    return hits[0] + 1


def cover_names(paths):
    """Cover property labels (module.label) and covergroup names per file."""
    names = {}
    for path in paths:
        try:
            with open(path, encoding="utf-8") as handle:
                text = handle.read()
        except OSError as error:
            fail(f"cannot read {path}: {error}")
        module = None
        for line in text.splitlines():
            match = re.match(r"\s*module\s+(\w+)", line)
            if match:
                module = match.group(1)
            match = re.match(r"\s*(\w+)\s*:\s*cover\s+property\b", line)
            if match:
                names[f"{module}.{match.group(1)}"] = path
            match = re.match(r"\s*covergroup\s+(\w+)", line)
            if match:
                names[f"{match.group(1)}."] = path
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) < 5:
        fail(__doc__.splitlines()[0])
    dat_path, info_path, exclusion_path, minimum = sys.argv[1:5]
    minimum = float(minimum)
    cover_files = sys.argv[5:]
    points = read_points(dat_path)
    info_lines = read_info_lines(info_path)

    # line and branch points of the rtl, summed over instances
    line_hits = collections.defaultdict(lambda: collections.defaultdict(int))
    spans = collections.defaultdict(set)
    branches = collections.defaultdict(int)
    users = collections.defaultdict(int)
    for point in points:
        file_name = point["f"]
        if point["t"] == "user":
            # a parameterized checker module's name carries a __ suffix
            module = point.get("page", "").partition("/")[2].split("__")[0]
            users[(file_name, f"{module}.{point['o']}")] += point["count"]
            continue
        if point["t"] == "covergroup":
            users[(file_name, point["h"])] += point["count"]
            continue
        if not file_name.startswith("rtl/"):
            continue
        if point["t"] not in ("line", "branch"):
            fail(f"{file_name}:{point['l']}: point of unknown type '{point['t']}'")
        for line in span_lines(point):
            line_hits[file_name][line] = max(line_hits[file_name][line], point["count"])
        spans[(file_name, int(point["l"]))].update(span_lines(point))
        if point["t"] == "branch" or point["o"] == "case":
            key = (file_name, int(point["l"]), int(point.get("n", 0)), point["o"])
            branches[key] += point["count"]
    if not line_hits:
        fail(f"{dat_path}: no rtl points")

    # the lines must agree with verilator_coverage's own lcov figures
    for file_name, lines in line_hits.items():
        own = {line for line, count in info_lines.get(file_name, {}).items()}
        if own != set(lines):
            fail(f"{file_name}: {len(lines)} lines here against {len(own)} in "
                 f"{info_path}")
        for line, count in info_lines[file_name].items():
            if (count > 0) != (lines[line] > 0):
                fail(f"{file_name}:{line}: hit here and in {info_path} disagree")

    # exclusions
    excluded_lines = set()
    excluded_branches = set()
    print("Exclusions")
    for number, file_name, kind, line_text, reason in read_exclusions(exclusion_path):
        line = find_line(exclusion_path, number, file_name, line_text)
        if kind == "line":
            # the line and every line of the blocks that start on it
            covered = spans.get((file_name, line), set()) | {line}
            for each in covered:
                if each not in line_hits.get(file_name, {}):
                    fail(f"{exclusion_path}:{number}: {file_name}:{each} has no line point")
                if line_hits[file_name][each] > 0:
                    fail(f"{exclusion_path}:{number}: {file_name}:{each} is excluded "
                         "but was hit")
                excluded_lines.add((file_name, each))
            matched = [key for key in branches if key[0] == file_name and key[1] == line]
        else:
            matched = [key for key in branches if key[0] == file_name
                       and key[1] == line and key[3] == kind[7:]]
            if not matched:
                fail(f"{exclusion_path}:{number}: {file_name}:{line} has no "
                     f"{kind[7:]} branch")
        for key in matched:
            if branches[key] > 0:
                fail(f"{exclusion_path}:{number}: {file_name}:{line} {key[3]} is "
                     "excluded but was hit")
            excluded_branches.add(key)
        print(f"  {file_name}:{line} {kind}: {reason}")

    # per file figures
    totals = [0, 0, 0, 0]
    rows = []
    for file_name in sorted(line_hits):
        lines = {line: count for line, count in line_hits[file_name].items()
                 if (file_name, line) not in excluded_lines}
        file_branches = {key: count for key, count in branches.items()
                         if key[0] == file_name and key not in excluded_branches}
        figures = (sum(1 for count in lines.values() if count > 0), len(lines),
                   sum(1 for count in file_branches.values() if count > 0),
                   len(file_branches))
        totals = [total + figure for total, figure in zip(totals, figures)]
        rows.append((file_name, figures))
    print()
    print(f"{'file':32} {'lines':>15} {'branches':>15}")
    for file_name, (line_hit, line_total, branch_hit, branch_total) in rows:
        print(f"{file_name:32} {line_hit:5}/{line_total:<5} "
              f"{percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:<5} "
              f"{percent(branch_hit, branch_total):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'rtl':32} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}%"
          f" {totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}%")

    # cover points
    print()
    print("Cover points")
    expected = cover_names(cover_files)
    found = {name: count for (file_name, name), count in users.items()
             if file_name in cover_files}
    missing = []
    for name in sorted(expected, key=lambda name: (expected[name], name)):
        if name.endswith("."):
            if not any(key.startswith(name) for key in found):
                print(f"  {name[:-1]:40} no data")
                missing.append(name[:-1])
        elif name not in found:
            print(f"  {name:40} no data")
            missing.append(name)
    points_total = 0
    for name, count in sorted(found.items(), key=lambda item: item[0]):
        points_total += 1
        print(f"  {name:48} {count}")
        if count == 0:
            missing.append(name)
    others = [(key, count) for key, count in users.items() if key[0] not in cover_files]
    for (file_name, name), count in sorted(others):
        print(f"  {name:40} {count} ({os.path.basename(file_name)}, not a plan point)")

    problems = []
    if line_percent < minimum:
        problems.append(f"line coverage {line_percent:.1f}% under {minimum:g}%")
    if branch_percent < minimum:
        problems.append(f"branch coverage {branch_percent:.1f}% under {minimum:g}%")
    if missing:
        problems.append(f"{len(missing)} cover points without a hit: "
                        + " ".join(missing))
    print()
    for problem in problems:
        print(f"FAIL coverage: {problem}")
    if problems:
        sys.exit(1)
    print(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{points_total} cover points hit")


if __name__ == "__main__":
    main()
