#!/usr/bin/env python3
"""Runs the deliberate test bugs of mutants.tsv whose unit is listed in ci_units, and those of found.tsv.

Each mutant is applied to a copy of rtl/ and dv/ under build/mutants/, and the unit's own suite runs on the
copy. A mutant of unit top runs only the top-level tests named in its row, on the main build folder's clips and
references, which make test-top prepares. The mutant is killed when the suite fails (a failed check, an assertion or the testbench's cycle
watchdog), and the failing test then passes on the copy with the line restored. A copy that does not build, a
wall-clock time-out, or a test that fails without the mutant too, is not a kill. Survivors fail the run unless
they are listed in waivers with a reason. MUTANT_JOBS sets how many suites run at once (4), and ONLY_MUTANTS
restricts the run to the listed identifiers.
"""
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..'))
HERE = os.path.join(ROOT, 'dv', 'mutants')
TIMEOUT = 900


def listed(name):
    path = os.path.join(HERE, name)
    if not os.path.exists(path):
        return {}
    entries = {}
    for line in open(path):
        line = line.strip()
        if line and not line.startswith('#'):
            key, _, reason = line.partition(' ')
            entries[key] = reason
    return entries


def suite_tops(unit):
    tops = []
    for line in open(os.path.join(ROOT, 'dv', unit, 'suite')):
        words = line.split()
        if words and not words[0].startswith('#') and words[1] not in tops:
            tops.append(words[1])
    return tops


def link_top_inputs(top_build, copy):
    # clips, pictures and model dumps are shared; the copy writes its own logs and output pictures
    source = os.path.join(ROOT, top_build, 'top')
    target = os.path.join(copy, 'build', 'top')
    os.makedirs(os.path.join(target, 'out'), exist_ok=True)
    for entry in os.listdir(source):
        if entry != 'out' and os.path.isdir(os.path.join(source, entry)):
            os.symlink(os.path.join(source, entry), os.path.join(target, entry))


def run_one(row, build, model, top_build):
    ident, unit, path, number, _, _, old, new, catching = row
    copy = os.path.join(build, ident)
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ('rtl', 'dv', 'tools', 'syn', 'pnr'):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns('build', '*.o'))
    shutil.copy2(os.path.join(ROOT, 'Makefile'), copy)
    # the model built once in the main build folder, newer than its sources, so the copy does not rebuild it
    os.makedirs(os.path.join(copy, 'build', 'model'), exist_ok=True)
    shutil.copy2(model, os.path.join(copy, 'build', 'model'))
    target = os.path.join(copy, path)
    lines = open(target).read().split('\n')
    # edits above a drawn line move it; it is found again as the nearest line with the same text
    drawn = int(number) - 1
    matches = [index for index in range(max(0, drawn - 50), min(len(lines), drawn + 51))
               if lines[index].strip() == old]
    if not matches:
        return 'line gone'
    index = min(matches, key=lambda candidate: abs(candidate - drawn))
    line = lines[index]
    lines[index] = line[:len(line) - len(line.lstrip())] + new
    with open(target, 'w') as handle:
        handle.write('\n'.join(lines))
    env = dict(os.environ)
    env['STOP_ON_FAIL'] = '1'
    env.pop('ONLY', None)
    if unit == 'top':
        link_top_inputs(top_build, copy)
        env['ONLY'] = ' '.join(name.split('/', 1)[1] for name in catching.split(','))
    for top in suite_tops(unit):
        elab = subprocess.run(env['SIM_ELAB'].split() + ['-F', os.path.join(copy, 'dv', unit, 'tb.f'), '--top', top],
                              cwd=copy, capture_output=True, text=True, env=env)
        if elab.returncode != 0:
            return 'survived (does not build)'
    try:
        suite = subprocess.run([os.path.join(copy, 'dv', 'bin', 'run_suite'), unit, os.path.join(copy, 'build')],
                               cwd=copy, capture_output=True, text=True, env=env, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return 'survived (wall-clock time-out)'
    if suite.returncode == 0:
        return 'survived'

    # the failing test must pass on the same copy with the line restored, or the failure is not the mutant's
    failing = [line.split()[1].split('/', 1)[1] for line in suite.stdout.split('\n') if line.startswith('FAIL ')]
    if not failing:
        return 'survived (the suite failed before any test)'
    log = os.path.join(copy, 'build', unit, failing[0] + '.log')
    shutil.copy2(log, log.replace('.log', '.mutant.log'))
    lines[index] = line
    with open(target, 'w') as handle:
        handle.write('\n'.join(lines))
    env['ONLY'] = failing[0]
    try:
        control = subprocess.run([os.path.join(copy, 'dv', 'bin', 'run_suite'), unit, os.path.join(copy, 'build')],
                                 cwd=copy, capture_output=True, text=True, env=env, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return f'survived ({failing[0]} timed out unmutated)'
    if control.returncode != 0:
        return f'survived ({failing[0]} fails unmutated too)'
    return f'killed by {failing[0]}'


def main():
    top_build = sys.argv[1] if len(sys.argv) > 1 else 'build'
    build = os.path.join(ROOT, top_build, 'mutants')
    model = os.path.join(ROOT, top_build, 'model', 'nv_model')
    os.makedirs(build, exist_ok=True)
    units = listed('ci_units')
    waivers = listed('waivers')
    if len(waivers) > 2:
        print('FAIL mutants: more than two waivers')
        return 1
    rows = [line.rstrip('\n').split('\t') for line in open(os.path.join(HERE, 'mutants.tsv'))][1:]
    rows = [row for row in rows if row[1] in units]
    rows += [line.rstrip('\n').split('\t') for line in open(os.path.join(HERE, 'found.tsv'))][1:]
    if os.environ.get('ONLY_MUTANTS'):
        rows = [row for row in rows if row[0] in os.environ['ONLY_MUTANTS'].split()]
    if not rows:
        print('FAIL mutants: no mutant of a unit in ci_units')
        return 1
    built = subprocess.run(['make', '-s', '-C', ROOT, 'model', f'BUILD={top_build}'], capture_output=True, text=True)
    if built.returncode != 0 or not os.path.exists(model):
        print('FAIL mutants: the reference model does not build')
        return 1
    if any(row[1] == 'top' for row in rows) and not os.path.isdir(os.path.join(ROOT, top_build, 'top', 'ref')):
        print('FAIL mutants: the top-level references are missing (make test-top prepares them)')
        return 1
    failures = 0
    with ThreadPoolExecutor(max_workers=int(os.environ.get('MUTANT_JOBS', '4'))) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, build, model, top_build), rows))
    for row, outcome in zip(rows, outcomes):
        note = ''
        if not outcome.startswith('killed'):
            if row[0] in waivers:
                note = f' (waived: {waivers[row[0]]})'
            else:
                failures += 1
        print(f'{row[0]} {row[1]:6} {row[2]}:{row[3]} {outcome}{note}')
    print(f'{len(rows) - failures} of {len(rows)} mutants killed or waived')
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
