#!/usr/bin/env python3
"""Runs a unit's whole suite once per planted fault of faults.tsv and records which tests fail.

faults.py BUILD [ID ...] applies each fault (all when no ID is given) to a copy of rtl/ and dv/ under
BUILD/faults/ID and runs the unit's suite there without stopping at the first failure. The verdict of every
test goes to BUILD/faults/ID.txt. A failed check, an assertion or the testbench's cycle watchdog is a fail. A
copy that does not build is recorded as such and a test stopped by the wall-clock limit is recorded as a
time-out, and neither is a fail. faults.py --table BUILD UNIT prints, for each test of the unit's suite, the
faults that failed it, using BUILD/faults/base_UNIT.txt (the suite on the unchanged design, written by
faults.py BUILD base UNIT) to keep only tests that pass without a fault.
"""
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..'))
HERE = os.path.join(ROOT, 'dv', 'mutants')
TEST_TIMEOUT = 600
LOG_KEEP = 1 << 20


def faults():
    rows = {}
    for line in open(os.path.join(HERE, 'faults.tsv')):
        if not line.strip() or line.startswith('#') or line.startswith('id\t'):
            continue
        ident, unit, path, old, new, description = line.rstrip('\n').split('\t')
        edit = (path, old.replace('\\n', '\n'), new.replace('\\n', '\n'))
        # a fault of several edits takes one row for each, under the same identifier
        if ident in rows:
            rows[ident][1].append(edit)
        else:
            rows[ident] = (unit, [edit], description)
    return rows


def suite_names(unit):
    names = []
    for line in open(os.path.join(ROOT, 'dv', unit, 'suite')):
        words = line.split()
        if words and not words[0].startswith('#'):
            names.append(words)
    return names


def run_suite(copy, unit, out, only=None):
    env = dict(os.environ)
    env['SIM'] = f'timeout {TEST_TIMEOUT} ' + env['SIM']
    env.pop('STOP_ON_FAIL', None)
    env.pop('ONLY', None)
    if only is not None:
        env['ONLY'] = ' '.join(only)
    subprocess.run([os.path.join(copy, 'dv', 'bin', 'run_suite'), unit, os.path.join(copy, 'build')],
                   cwd=copy, capture_output=True, text=True, env=env)
    with open(out, 'w') as handle:
        for words in suite_names(unit):
            name = words[0]
            if only is not None and name not in only:
                continue
            rc_path = os.path.join(copy, 'build', unit, name + '.rc')
            log_path = os.path.join(copy, 'build', unit, name + '.log')
            rc = open(rc_path).read().strip() if os.path.exists(rc_path) else 'none'
            log = open(log_path, errors='replace').read() if os.path.exists(log_path) else ''
            passed = rc == '0' and '\nTEST PASSED' in '\n' + log and '\nTEST FAILED' not in '\n' + log
            if passed:
                verdict = 'pass'
            elif rc == '124':
                verdict = 'timeout'
            else:
                verdict = 'fail'
            handle.write(f'{name} {verdict}\n')


def make_copy(copy):
    shutil.rmtree(copy, ignore_errors=True)
    # syn/ and pnr/ hold make includes, which the copy needs to build the model
    for folder in ('rtl', 'dv', 'tools', 'syn', 'pnr'):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns('build', '*.o'))
    shutil.copy2(os.path.join(ROOT, 'Makefile'), copy)


def copy_model(build, copy):
    # the model built once, newer than its sources, so the copy does not rebuild it
    model = os.path.join(build, 'model', 'nv_model')
    if os.path.exists(model):
        os.makedirs(os.path.join(copy, 'build', 'model'), exist_ok=True)
        shutil.copy2(model, os.path.join(copy, 'build', 'model'))


def run_fault(build, ident, row):
    unit, edits, _ = row
    copy = os.path.join(build, 'faults', ident)
    make_copy(copy)
    copy_model(build, copy)
    for path, old, new in edits:
        target = os.path.join(copy, path)
        text = open(target).read()
        if text.count(old) != 1:
            return f'{ident}: the text to replace occurs {text.count(old)} times in {path}'
        with open(target, 'w') as handle:
            handle.write(text.replace(old, new))
    out = os.path.join(build, 'faults', ident + '.txt')
    tops = sorted({words[1] for words in suite_names(unit)})
    for top in tops:
        elab = subprocess.run(os.environ['SIM_ELAB'].split() + ['-F', os.path.join(copy, 'dv', unit, 'tb.f'),
                                                                '--top', top],
                              cwd=copy, capture_output=True, text=True)
        if elab.returncode != 0:
            with open(out, 'w') as handle:
                handle.write('does not build\n')
            return f'{ident}: does not build'
    only = remaining(build, unit) if os.environ.get('REMAINING') else None
    if only == []:
        return f'{ident}: no test left to run'
    run_suite(copy, unit, out, only)
    # the logs stay, the copy's sources and the model's dumps go
    shutil.rmtree(os.path.join(copy, 'rtl'))
    results = os.path.join(copy, 'build', unit)
    for entry in os.listdir(results):
        path = os.path.join(results, entry)
        if os.path.isdir(path):
            shutil.rmtree(path)
        elif os.path.getsize(path) > LOG_KEEP:
            # an assertion that fires every cycle writes hundreds of MB
            os.truncate(path, LOG_KEEP)
    failed = [line.split()[0] for line in open(out) if line.split()[1] == 'fail']
    ran = len(only) if only is not None else len(suite_names(unit))
    return f'{ident}: {len(failed)} of {ran} tests fail'


def verdicts(path):
    if not os.path.exists(path):
        return {}
    return dict(line.split()[:2] for line in open(path) if len(line.split()) == 2)


def base_verdicts(build, unit):
    path = os.path.join(build, 'faults', f'base_{unit}.txt')
    return verdicts(path)


def unit_results(build, unit):
    return {ident: verdicts(os.path.join(build, 'faults', ident + '.txt'))
            for ident, row in faults().items() if row[0] == unit}


def remaining(build, unit):
    # tests that pass on the unchanged design and that no fault run so far has failed
    base = base_verdicts(build, unit)
    results = unit_results(build, unit)
    return [words[0] for words in suite_names(unit) if base.get(words[0]) == 'pass'
            and not any(result.get(words[0]) == 'fail' for result in results.values())]


def table(build, unit):
    base = base_verdicts(build, unit)
    results = unit_results(build, unit)
    for words in suite_names(unit):
        name = words[0]
        killers = [ident for ident, result in results.items() if result.get(name) == 'fail']
        state = base.get(name, 'not run')
        print(f'{name} base={state} failed_by={",".join(killers) or "-"}')


def rst(build, unit):
    # the test plan's table of a unit: the tests grouped by the first fault, in table order, that failed them
    base = base_verdicts(build, unit)
    rows = faults()
    results = unit_results(build, unit)
    groups = {}
    for words in suite_names(unit):
        name = words[0]
        killers = [ident for ident in results if results[ident].get(name) == 'fail']
        if base.get(name) != 'pass':
            key = f'({base.get(name, "not run")} unchanged)'
        else:
            key = killers[0] if killers else '(none)'
        groups.setdefault(key, []).append(name)
    print('.. list-table::\n   :header-rows: 1\n   :widths: 60 10 30\n')
    print('   * - Tests\n     - Fault\n     - Change')
    for key, names in groups.items():
        change = rows[key][2] if key in rows else ''
        print(f'   * - {", ".join(names)}\n     - {key}\n     - {change}')


def make_base(build, unit):
    copy = os.path.join(build, 'faults', 'base')
    make_copy(copy)
    copy_model(build, copy)
    run_suite(copy, unit, os.path.join(build, 'faults', f'base_{unit}.txt'))


def main():
    if sys.argv[1] in ('--table', '--rst'):
        (table if sys.argv[1] == '--table' else rst)(os.path.abspath(sys.argv[2]), sys.argv[3])
        return 0
    build = os.path.abspath(sys.argv[1])
    rows = faults()
    units = list(dict.fromkeys(row[0] for row in rows.values()))
    names = sys.argv[2:]
    if names and all(name in rows for name in names):
        for ident in names:
            print(run_fault(build, ident, rows[ident]), flush=True)
        return 0

    # whole units: the suite on the unchanged design, then each fault on the tests that none before it failed
    subprocess.run(['make', '-s', '-C', ROOT, 'model', f'BUILD={build}'], check=True)
    os.environ['REMAINING'] = '1'
    for unit in names or units:
        for ident, row in rows.items():
            if row[0] == unit and os.path.exists(os.path.join(build, 'faults', ident + '.txt')):
                os.remove(os.path.join(build, 'faults', ident + '.txt'))
        make_base(build, unit)
        for ident, row in rows.items():
            if row[0] == unit:
                print(run_fault(build, ident, row), flush=True)
        table(build, unit)
    return 0


if __name__ == '__main__':
    sys.exit(main())
