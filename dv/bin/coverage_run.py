#!/usr/bin/env python3
# coverage_run.py: builds each testbench of the coverage run in Verilator and runs its tests, several at a time,
# each test writing its own coverage data
import argparse
import collections
import os
import re
import shlex
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def read_suite(path):
    tests = {}
    with open(path) as suite:
        for line in suite:
            words = line.split()
            if not words or words[0].startswith('#'):
                continue
            tests[words[0]] = (words[1], words[2:])
    return tests


def known_issues():
    path = os.path.join(ROOT, 'dv', 'known_issues')
    names = set()
    if os.path.exists(path):
        with open(path) as issues:
            for line in issues:
                words = line.split()
                if words:
                    names.add(words[0])
    return names


# the suites' tool-neutral words as Verilator's run-time options, with the build's parameters and defines apart
def runtime_options(words):
    options = []
    params = []
    words = list(words)
    while words:
        word = words.pop(0)
        if word == '-D' and words:
            params.append('-D' + words.pop(0))
        elif word.startswith('seed='):
            options.append('+verilator+seed+' + word[len('seed='):])
        elif word.startswith('random-state='):
            seed = word[len('random-state='):].split(':')[0]
            options += ['+verilator+rand+reset+2', '+verilator+seed+' + seed]
        elif word.startswith(('-G', '-D')):
            params.append(word)
        else:
            options.append(word)
    return options, params


class Build:
    # NAME=UNIT:TOP[:OPTION,...] with -G parameters and -D defines as options; its tests are those of the unit's
    # suite with that top and those options, or the ones named
    def __init__(self, spec, tests, out_dir, build_dir):
        name, _, rest = spec.partition('=')
        parts = rest.split(':')
        if not name or len(parts) < 2 or len(parts) > 3:
            raise ValueError(f'build {spec!r} is not NAME=UNIT:TOP[:OPTIONS]')
        self.name = name
        self.unit = parts[0]
        self.top = parts[1]
        self.params = [param for param in parts[2].split(',') if param] if len(parts) == 3 else []
        self.filelist = os.path.join('dv', self.unit, 'tb.f')
        self.suite_path = os.path.join(ROOT, 'dv', self.unit, 'suite')
        self.obj = os.path.join(out_dir, 'obj', name)
        self.data_dir = os.path.join(out_dir, 'tests', name)
        self.run_dir = os.path.join(build_dir, self.unit)
        self.tests = tests
        self.ok = False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('out_dir')
    parser.add_argument('--build-dir', default='build')
    parser.add_argument('--build', action='append', default=[], help='NAME=UNIT:TOP[:-GNAME=VALUE,-DNAME...]')
    parser.add_argument('--tests', action='append', default=[], help='NAME=TEST,TEST... (all of its top otherwise)')
    parser.add_argument('--verilator', required=True, help='Verilator command and options, without the top')
    parser.add_argument('--verilator-jobs', type=int, default=2)
    parser.add_argument('--jobs', type=int, default=8, help='cores to use; a build takes --verilator-jobs of them')
    parser.add_argument('--timeout', type=int, default=900, help='seconds a test may run')
    args = parser.parse_args()

    out_dir = os.path.abspath(args.out_dir)
    build_dir = os.path.abspath(args.build_dir)
    chosen = {}
    for spec in args.tests:
        name, _, names = spec.partition('=')
        chosen[name] = names.split() if ' ' in names else [n for n in names.split(',') if n]
    try:
        builds = [Build(spec, chosen.get(spec.partition('=')[0]), out_dir, build_dir) for spec in args.build]
    except ValueError as error:
        print(f'FAIL coverage: {error}')
        return 1
    known = known_issues()
    failed = []
    lock = threading.Condition()
    # builds take up to three quarters of the cores, and tests the rest until every build is done
    cores_total = max(args.jobs, 1)
    build_cores = min(args.verilator_jobs, cores_total)
    build_slots = max(1, 3 * cores_total // (4 * build_cores))
    free = [cores_total]
    builds_running = [0]
    builds_pending = [len(args.build)]
    results = []

    next_build = [0]
    queue = collections.deque()

    def take(token=None, build=None):
        with lock:
            if build is not None:
                while free[0] < build_cores or builds_running[0] >= build_slots or next_build[0] != build:
                    lock.wait()
                next_build[0] += 1
                builds_running[0] += 1
                builds_pending[0] -= 1
                free[0] -= build_cores
                return build_cores
            # tests start in the order in which they were queued
            while True:
                reserved = build_cores * min(build_slots - builds_running[0], builds_pending[0])
                if queue[0] is token and (free[0] - reserved >= 1 or (free[0] == cores_total and
                                                                    reserved >= cores_total)):
                    break
                lock.wait()
            queue.popleft()
            free[0] -= 1
            lock.notify_all()
            return 1

    def give(cores, build=False):
        with lock:
            free[0] += cores
            builds_running[0] -= int(build)
            lock.notify_all()

    def report(line, fault=False):
        with lock:
            print(line, flush=True)
            if fault:
                failed.append(line)

    def plan(build):
        suite = read_suite(build.suite_path)
        names = build.tests
        if names is None:
            names = [name for name, (top, words) in suite.items()
                     if top == build.top and sorted(runtime_options(words)[1]) == sorted(build.params)]
            if not names:
                report(f'FAIL {build.name}: no test of {build.top} in dv/{build.unit}/suite', True)
        runs = []
        for name in names:
            # FOLDER/TEST names a test of dv/UNIT/FOLDER/suite, run in the build folder's UNIT/FOLDER
            folder, _, test = name.rpartition('/')
            tests = read_suite(os.path.join(ROOT, 'dv', build.unit, folder, 'suite')) if folder else suite
            if test not in tests:
                report(f'FAIL {build.name}/{name}: not in dv/{build.unit}/{folder + "/" if folder else ""}suite', True)
                continue
            top, words = tests[test]
            options, params = runtime_options(words)
            if top != build.top or sorted(params) != sorted(build.params):
                report(f'FAIL {build.name}/{name}: its top {top} {" ".join(params)} is not this build', True)
                continue
            run_dir = os.path.join(build.run_dir, folder)
            os.makedirs(run_dir, exist_ok=True)
            runs.append((name, options, run_dir))
        return runs

    def run_build(build):
        cores = take(build=builds.index(build))
        start = time.time()
        os.makedirs(build.obj, exist_ok=True)
        log = os.path.join(build.obj, 'build.log')
        command = (shlex.split(args.verilator) + ['-j', str(args.verilator_jobs), '--top-module', build.top]
                   + build.params + ['-Mdir', build.obj, '-o', 'vsim', '-F', build.filelist])
        with open(log, 'w') as output:
            status = subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT).returncode
        give(cores, build=True)
        build.ok = status == 0 and os.path.exists(os.path.join(build.obj, 'vsim'))
        if build.ok:
            report(f'BUILT {build.name} {time.time() - start:.0f} s')
        else:
            report(f'FAIL {build.name}: Verilator build, exit {status}, see {log}', True)

    def run_test(build, name, options, run_dir, token):
        take(token)
        data = os.path.join(build.data_dir, name.replace('/', '_') + '.dat')
        log = os.path.join(build.data_dir, name.replace('/', '_') + '.log')
        for stale in (data, log):
            if os.path.exists(stale):
                os.remove(stale)
        command = [os.path.join(build.obj, 'vsim'), '+verilator+error+limit+100000',
                   '+verilator+coverage+file+' + data] + options
        start = time.time()
        with open(log, 'w') as output:
            try:
                status = subprocess.run(command, cwd=run_dir, stdout=output, stderr=subprocess.STDOUT,
                                        timeout=args.timeout).returncode
            except subprocess.TimeoutExpired:
                status = 'time-out'
        give(1)
        seconds = time.time() - start
        with open(log, errors='replace') as output:
            text = output.read()
        passed = (status == 0 and re.search(r'^TEST PASSED', text, re.M) is not None
                  and re.search(r'^TEST FAILED', text, re.M) is None)
        has_data = os.path.exists(data)
        # a test fails in the coverage run as listed for the suite, or as listed for Verilator alone
        listed = any(f'{prefix}{build.unit}/{test}' in known for prefix in ('', 'verilator/')
                     for test in (name, name.rpartition('/')[2]))
        verdict = 'PASS' if passed and has_data else 'KNOWN' if listed and has_data else 'FAIL'
        notes = [] if has_data else ['no coverage data']
        if not passed:
            notes.append(f'exit {status}')
        detail = f' ({", ".join(notes)}, see {log})' if notes else ''
        # the data of a failed test is not merged, as what it exercised may not be what the design should do
        if verdict == 'FAIL' and has_data:
            os.replace(data, data + '.failed')
            notes.append('data not merged')
            detail = f' ({", ".join(notes)}, see {log})'
        results.append((build.name, name, seconds))
        report(f'{verdict} {build.name}/{name} {seconds:.0f} s{detail}', verdict == 'FAIL')

    # each build's tests start once it is built; the builds start in the order listed
    start = time.time()
    threads = []
    plans = {}
    for build in builds:
        os.makedirs(build.data_dir, exist_ok=True)
        os.makedirs(build.run_dir, exist_ok=True)
        plans[build.name] = plan(build)

    def build_and_run(build):
        run_build(build)
        if not build.ok:
            return
        tokens = [object() for _ in plans[build.name]]
        with lock:
            queue.extend(tokens)
        workers = [threading.Thread(target=run_test, args=(build,) + run + (token,))
                   for run, token in zip(plans[build.name], tokens)]
        for worker in workers:
            worker.start()
        for worker in workers:
            worker.join()

    for build in builds:
        thread = threading.Thread(target=build_and_run, args=(build,))
        thread.start()
        threads.append(thread)
        time.sleep(0.1)
    for thread in threads:
        thread.join()

    slowest = sorted(results, key=lambda result: -result[2])[:5]
    print(f'ran {len(results)} tests of {len(builds)} builds in {time.time() - start:.0f} s; the slowest: '
          + ', '.join(f'{build}/{name} {seconds:.0f} s' for build, name, seconds in slowest))
    if failed:
        print(f'FAIL coverage runs: {len(failed)} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
