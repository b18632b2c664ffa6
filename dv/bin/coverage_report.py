#!/usr/bin/env python3
# coverage_report.py DATA: line and branch coverage of the RTL per unit from Verilator's merged coverage data,
# with the exclusions applied, and the test plan's cover points
import argparse
import glob
import os
import re
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# decision arms among the line points; every point of Verilator's branch type counts as one too
ARMS = {'if', 'else', 'elsif', 'case', 'cond_then', 'cond_else'}


class ParseError(Exception):
    pass


def file_list(path):
    files = []
    base = os.path.dirname(path)
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            words = line.split()
            if not words or words[0].startswith('//'):
                continue
            if words[0] in ('-F', '-f') and len(words) == 2:
                files += file_list(os.path.join(base, words[1]))
            elif len(words) == 1 and not words[0].startswith(('-', '+')):
                files.append(os.path.relpath(os.path.normpath(os.path.join(base, words[0])), ROOT))
            else:
                raise ParseError(f'{path}:{number}: not a file or -F line')
    return files


def unit_of(path):
    parts = path.split('/')
    return parts[1] if len(parts) > 2 and parts[0] == 'rtl' else None


def statement_lines(text, line):
    if not text:
        return [line]
    lines = []
    for part in text.split(','):
        first, _, last = part.partition('-')
        if not first.isdigit() or (last and not last.isdigit()):
            raise ParseError(f'statement lines {text!r}')
        lines += range(int(first), int(last or first) + 1)
    return lines


# a record is C '\x01KEY\x02VALUE\x01KEY\x02VALUE...' COUNT
KEY_PATTERN = re.compile(r'\x01([^\x01\x02]*)\x02([^\x01\x02]*)')


def parse_record(body):
    fields = dict(KEY_PATTERN.findall(body))
    if not body.startswith('\x01') or KEY_PATTERN.sub('', body):
        raise ParseError('record not in key and value pairs')
    return fields


def read_points(path):
    points = []
    with open(path, errors='strict') as data:
        lines = data.read().split('\n')
    if not lines or not lines[0].startswith('# SystemC::Coverage-'):
        raise ParseError(f'{path}: no coverage header')
    for number, line in enumerate(lines[1:], 2):
        if not line:
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ParseError(f'{path}:{number}: not a coverage record')
        try:
            fields = parse_record(match.group(1))
        except ParseError as error:
            raise ParseError(f'{path}:{number}: {error}')
        required = ('f', 'l', 't', 'h', 'bin') if fields.get('t') == 'covergroup' else ('f', 'l', 't', 'o')
        for key in required:
            if key not in fields:
                raise ParseError(f'{path}:{number}: no {key} field')
        if not fields['l'].isdigit():
            raise ParseError(f'{path}:{number}: line number {fields["l"]!r}')
        try:
            lines_of = statement_lines(fields.get('S', ''), int(fields['l']))
        except ParseError as error:
            raise ParseError(f'{path}:{number}: {error}')
        points.append({
            'file': os.path.relpath(os.path.normpath(os.path.join(ROOT, fields['f'])), ROOT),
            'line': int(fields['l']),
            'column': fields.get('n', ''),
            'type': fields['t'],
            'comment': fields.get('o', ''),
            'bin': fields.get('h', ''),
            'lines': lines_of,
            'count': int(match.group(2)),
        })
    return points


# the lines from each `ifndef SYNTHESIS to its `endif in the RTL files, as (file, first, last)
def synthesis_off(files):
    ranges = []
    for path in files:
        with open(os.path.join(ROOT, path)) as source:
            lines = source.read().split('\n')
        number = 0
        while number < len(lines):
            if re.match(r'\s*`ifndef\s+SYNTHESIS\b', lines[number]):
                depth = 1
                last = number + 1
                while depth and last < len(lines):
                    if re.match(r'\s*`if(n?def)\b', lines[last]):
                        depth += 1
                    elif re.match(r'\s*`endif\b', lines[last]):
                        depth -= 1
                    last += 1
                if depth:
                    raise ParseError(f'{path}:{number + 1}: `ifndef SYNTHESIS without its `endif')
                ranges.append((path, number + 1, last))
                number = last
            number += 1
    return ranges


def read_exclusions(path, files):
    rules = []
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            text = line.strip()
            if not text or text.startswith('#'):
                continue
            match = re.fullmatch(r'`ifndef SYNTHESIS\s+(\S.*)', text)
            if match:
                rules += [(file, first, last, match.group(1), number) for file, first, last in synthesis_off(files)]
                continue
            match = re.fullmatch(r'(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(\S.*)', text)
            if not match:
                raise ParseError(f'{path}:{number}: not FILE:LINE[-LINE] REASON')
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if last < first or not os.path.exists(os.path.join(ROOT, match.group(1))):
                raise ParseError(f'{path}:{number}: no such file or line range')
            rules.append((match.group(1), first, last, match.group(4), number))
    return rules


# the test plan's table of cover points: point, tests that reach it, and the bins that stand for it
def cover_points(path):
    with open(path) as plan:
        text = plan.read()
    section = re.search(r'^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)', text, re.M | re.S)
    if not section:
        raise ParseError(f'{os.path.relpath(path, ROOT)}: no Cover points section')
    rows = re.findall(r'^\s*\* - (.*)\n\s+- (.*)\n\s+- (.*)$', section.group(1), re.M)
    if len(rows) < 2:
        raise ParseError(f'{os.path.relpath(path, ROOT)}: no cover point table of three columns')
    points = []
    for point, tests, bins in rows[1:]:
        names = re.findall(r'``([^`]+)``', bins)
        if not names:
            raise ParseError(f'{os.path.relpath(path, ROOT)}: cover point {point!r} names no bin')
        points.append((point, tests, names))
    return points


def known_issues():
    path = os.path.join(ROOT, 'dv', 'known_issues')
    names = {}
    if os.path.exists(path):
        with open(path) as issues:
            for line in issues:
                words = line.split(None, 1)
                if words:
                    names[words[0]] = words[1].strip() if len(words) > 1 else ''
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('data')
    parser.add_argument('--filelist', default=os.path.join(ROOT, 'rtl', 'nv_vdec.f'))
    parser.add_argument('--exclusions', default=os.path.join(ROOT, 'dv', 'coverage', 'exclusions'))
    parser.add_argument('--testplan', default=os.path.join(ROOT, 'doc', 'testplan.rst'))
    parser.add_argument('--target', type=float, default=90.0)
    parser.add_argument('--missed', help='file for every line and branch missed, by file and line')
    args = parser.parse_args()

    try:
        rtl_files = file_list(args.filelist)
        points = read_points(args.data)
        sources = sorted(set(rtl_files) | set(glob.glob('rtl/**/*.sv', root_dir=ROOT, recursive=True)))
        rules = read_exclusions(args.exclusions, sources)
        plan_points = cover_points(args.testplan)
    except (ParseError, OSError, UnicodeDecodeError) as error:
        print(f'FAIL coverage: {error}')
        return 1

    # hits are summed over instances, so a line or branch counts once for its source
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    user_points = []
    bin_hits = defaultdict(int)
    for point in points:
        if point['type'] == 'covergroup':
            bin_hits[point['bin']] += point['count']
            continue
        if unit_of(point['file']) is None:
            if point['type'] == 'user':
                user_points.append(point)
            continue
        if point['type'] == 'line':
            for line in point['lines']:
                line_hits[(point['file'], line)] += point['count']
        if point['type'] == 'branch' or (point['type'] == 'line' and point['comment'] in ARMS):
            key = (point['file'], point['line'], point['column'], point['comment'])
            branch_hits[key] += point['count']
        elif point['type'] not in ('line', 'branch'):
            print(f'FAIL coverage: point of type {point["type"]} in {point["file"]}:{point["line"]}')
            return 1

    def excluded(path, line):
        for rule in rules:
            if rule[0] == path and rule[1] <= line <= rule[2]:
                return rule
        return None

    used_rules = set()
    units = sorted(({unit_of(path) for path in rtl_files} | {unit_of(key[0]) for key in line_hits}
                   | {unit_of(key[0]) for key in branch_hits}) - {None})
    figures = {unit: [0, 0, 0, 0, 0] for unit in units}
    missed = []
    for (path, line), count in sorted(line_hits.items()):
        rule = excluded(path, line)
        if rule:
            used_rules.add(rule[4])
            figures[unit_of(path)][4] += 1
            continue
        figures[unit_of(path)][1] += 1
        figures[unit_of(path)][0] += count > 0
        if count == 0:
            missed.append((path, line, 'line'))
    for (path, line, column, comment), count in sorted(branch_hits.items()):
        rule = excluded(path, line)
        if rule:
            used_rules.add(rule[4])
            figures[unit_of(path)][4] += 1
            continue
        figures[unit_of(path)][3] += 1
        figures[unit_of(path)][2] += count > 0
        if count == 0:
            missed.append((path, line, f'branch {comment} at column {column}'))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    failed = False
    print(f'{"unit":<8} {"lines":>15} {"%":>6} {"branches":>15} {"%":>6} {"excluded":>8}')
    total = [0, 0, 0, 0, 0]
    for unit in units:
        figure = figures[unit]
        total = [a + b for a, b in zip(total, figure)]
        if figure[1] == 0 and figure[3] == 0:
            print(f'{unit:<8} no line or branch point placed by Verilator')
            continue
        line_percent = percent(figure[0], figure[1])
        branch_percent = percent(figure[2], figure[3])
        below = (figure[1] and line_percent < args.target) or (figure[3] and branch_percent < args.target)
        print(f'{unit:<8} {figure[0]:>7}/{figure[1]:<7} {line_percent:6.1f} {figure[2]:>7}/{figure[3]:<7} '
              f'{branch_percent:6.1f} {figure[4]:>8}{"  below target" if below else ""}')
    if total[1] == 0 or total[3] == 0:
        print('FAIL coverage: the data holds no line or no branch point of the RTL')
        return 1
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f'{"total":<8} {total[0]:>7}/{total[1]:<7} {line_percent:6.1f} {total[2]:>7}/{total[3]:<7} '
          f'{branch_percent:6.1f} {total[4]:>8}')
    all_lines = [sum(count > 0 for count in line_hits.values()), len(line_hits)]
    all_branches = [sum(count > 0 for count in branch_hits.values()), len(branch_hits)]
    print(f'without the exclusions: {percent(*all_lines):.1f} % of lines ({all_lines[0]} of {all_lines[1]}) and '
          f'{percent(*all_branches):.1f} % of branches ({all_branches[0]} of {all_branches[1]})')
    known = known_issues()
    if line_percent < args.target or branch_percent < args.target:
        if 'coverage/figures' in known:
            print(f'KNOWN coverage/figures: {line_percent:.1f} % of lines and {branch_percent:.1f} % of branches '
                  f'against {args.target:.0f} %, listed in dv/known_issues')
        else:
            print(f'FAIL coverage: {line_percent:.1f} % of lines and {branch_percent:.1f} % of branches against '
                  f'{args.target:.0f} %')
            failed = True
    else:
        print(f'PASS coverage figures: at least {args.target:.0f} % of lines and of branches in total'
              + (' (coverage/figures is listed in dv/known_issues: take it off the list)'
                 if 'coverage/figures' in known else ''))

    unused = [rule for rule in rules if rule[4] not in used_rules]
    for rule in unused:
        print(f'FAIL coverage: exclusion on line {rule[4]} ({rule[0]}:{rule[1]}) matches no coverage point')
        failed = True

    if args.missed:
        with open(args.missed, 'w') as listing:
            for path, line, what in missed:
                listing.write(f'{path}:{line} {what}\n')
        print(f'{len(missed)} lines and branches missed, listed in {args.missed}')

    # cover points: every bin named by the test plan must be in the data and hit, or its miss listed
    print('cover points:')
    for point, tests, names in plan_points:
        missing = [name for name in names if name not in bin_hits]
        unhit = [name for name in names if name in bin_hits and bin_hits[name] == 0]
        counts = ', '.join(f'{name} {bin_hits[name]}' for name in names if name in bin_hits)
        if missing:
            print(f'FAIL cover point {point}: no bin {", ".join(missing)} in the data')
            failed = True
        elif not unhit:
            print(f'HIT {point} ({counts})')
        elif all(f'coverage/{name}' in known for name in unhit):
            print(f'KNOWN {point} ({counts}), listed in dv/known_issues: '
                  + '; '.join(known[f'coverage/{name}'] for name in unhit))
        else:
            print(f'FAIL cover point {point} not hit ({counts}), reached by {tests}')
            failed = True
    named = {name for _, _, names in plan_points for name in names}
    for name in sorted(set(bin_hits) - named):
        print(f'  bin {name} {bin_hits[name]} (in no cover point of the test plan)')
    if user_points:
        hit = sum(point['count'] > 0 for point in user_points)
        print(f'cover properties: {hit} of {len(user_points)} hit')

    print('FAIL coverage' if failed else 'PASS coverage')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
