#!/usr/bin/env python3
"""Apply each selected mutant to a copy of the sources and run its test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, '..', '..'))
sys.dont_write_bytecode = True
sys.path.insert(0, HERE)
from draw import read_table  # noqa: E402

COPIED = ['Makefile', 'rtl', 'dv', 'formal', 'tools', 'include', 'syn']
FILE_LISTS = ['rtl/nks_large.f', 'rtl/nks_small.f', 'rtl/nks_qrd_large.f', 'rtl/nks_qrd_small.f',
              'rtl/nks_dmrs_large.f', 'rtl/nks_dmrs_small.f']
CLOSING = re.compile(r'(\d+) passed, (\d+) failed\b')
CHECKS = re.compile(r'(\d+) checks, (\d+) errors\b')
RUNNER_FAILED = re.compile(r'^\S+ \S+ FAILED (.*)$', re.MULTILINE)
ASSERTION = re.compile(r'^.*Assertion failed in (\S+)', re.MULTILINE)
MAKE_VARIABLES = ('MAKEFLAGS', 'MFLAGS', 'MAKELEVEL', 'MAKEOVERRIDES')


def run(command, log, cwd, limit=None, shell=False):
    """Run a command in its own process group, return (status, timed out)."""
    env = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
    with open(log, 'w') as output:
        process = subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, shell=shell,
                                   start_new_session=True)
        try:
            return process.wait(timeout=limit), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            return None, True


def file_lists(folder, relative):
    """File lists of the builds that compile the changed file."""
    found = []
    for file_list in FILE_LISTS:
        path = os.path.join(folder, file_list)
        if os.path.exists(path) and relative in open(path).read().split():
            found.append(file_list)
    return found


def build_check(folder, relative, log):
    """Lint the module of the changed file in every build that has it; warnings do not count."""
    top = os.path.splitext(os.path.basename(relative))[0]
    verilator = os.environ.get('VERILATOR', 'verilator')
    lists = file_lists(folder, relative)
    if not lists:
        with open(log, 'w') as output:
            output.write('%%Error: %s is in none of %s\n' % (relative, ' '.join(FILE_LISTS)))
        return False
    for file_list in lists:
        command = [verilator, '--lint-only', '-Wno-fatal', '-Wno-lint', '-Wno-style',
                   '--top-module', top, '-f', file_list]
        status, _ = run(command, log, folder, limit=600)
        if status != 0:
            return False
    return True


def last_line(log, prefix=None):
    """First line of a log that starts with the prefix, else its last line."""
    with open(log, errors='replace') as text:
        lines = [line.strip() for line in text.read().splitlines() if line.strip()]
    marked = [line for line in lines if prefix and line.startswith(prefix)]
    if marked:
        return marked[0][:100]
    return lines[-1][:100] if lines else 'no output'


def test_command(row, template):
    if template:
        return template.replace('{test}', row['test']), True
    makefile, target = row['test'].split(':', 1)
    return ['make', '-f', makefile] + target.split() + ['BUILD=build'], False


def make_copy(folder, cases=None):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name),
                            ignore=shutil.ignore_patterns('__pycache__'))
        elif os.path.exists(source):
            shutil.copy2(source, folder)

    # the generated test cases depend on no RTL, so the copy takes them with their stamp
    if cases and os.path.exists(os.path.join(cases, 'stamp')):
        shutil.copytree(cases, os.path.join(folder, 'build', 'dv', 'cases'))


def sby_tasks(path):
    """Tasks of an sby file, or [None] when it has none."""
    tasks = []
    section = None
    for text in open(path).read().splitlines():
        text = text.strip()
        if text.startswith('['):
            section = text.strip('[]').strip()
        elif section == 'tasks' and text and not text.startswith('#'):
            tasks.append(text.split()[0])
    return tasks or [None]


def run_proof(folder, row, proof, args):
    """Equivalence proof of a surviving row, run in its copy: (passed, note)."""
    path = os.path.join(folder, proof)
    if not os.path.exists(path):
        return False, 'proof %s is missing' % proof
    log = os.path.join(folder, 'proof.log')
    tool = 'sby' if proof.endswith('.sby') else 'eqy'
    if not shutil.which(tool):
        return False, '%s is not on PATH, so proof %s cannot run' % (tool, proof)
    if proof.endswith('.sby'):
        here = os.path.dirname(path)
        base = os.path.splitext(os.path.basename(path))[0]
        for task in sby_tasks(path):
            command = ['sby', '-f', os.path.basename(path)] + ([task] if task else [])
            status, timed_out = run(command, log, here, limit=args.timeout)
            work = os.path.join(here, base + ('_' + task if task else ''))
            state = open(os.path.join(work, 'status')).read().split() if os.path.exists(
                os.path.join(work, 'status')) else ['ERROR']
            if timed_out or status != 0 or state[0] != 'PASS':
                return False, 'proof %s%s: %s' % (proof, ' ' + task if task else '',
                                                  'time-out' if timed_out else state[0])
        return True, 'proved by %s' % proof
    if proof.endswith('.eqy'):
        work = os.path.join(folder, 'build', 'proof')
        os.makedirs(work, exist_ok=True)
        config = os.path.join(work, row['id'] + '.eqy')
        with open(path) as text, open(config, 'w') as filled:
            filled.write(text.read().replace('@GOLD@', os.path.join(work, 'gold'))
                         .replace('@GATE@', os.path.join(folder, 'rtl'))
                         .replace('@PROOFS@', os.path.dirname(path)))
        status, timed_out = run(['eqy', '-f', '-d', os.path.join(work, row['id']), config], log, work,
                                limit=args.timeout)
        with open(log, errors='replace') as text:
            passed = 'DONE (PASS' in text.read()
        if timed_out or status != 0 or not passed:
            return False, 'proof %s: %s' % (proof, 'time-out' if timed_out else last_line(log))
        return True, 'proved by %s' % proof
    return False, 'proof %s is neither an sby nor an eqy file' % proof


def find_line(lines, row):
    """Line number of the old text: its own line, else the nearest line that holds it."""
    number = int(row['line'])
    if number <= len(lines) and lines[number - 1].strip() == row['old']:
        return number
    found = [index + 1 for index, text in enumerate(lines) if text.strip() == row['old']]
    if not found:
        return None
    return min(found, key=lambda candidate: abs(candidate - number))


def run_test(folder, row, args):
    """Outcome of the row's test in a copy: killed, survived, time-out or build error."""
    log = os.path.join(folder, 'test.log')
    command, shell = test_command(row, args.command)
    started = time.time()
    status, timed_out = run(command, log, folder, limit=args.timeout, shell=shell)
    with open(log, errors='replace') as text:
        output = text.read()
    closing = [match for match in CLOSING.finditer(output) if int(match.group(2))]
    failures = RUNNER_FAILED.findall(output)
    if timed_out:
        return 'time-out', 'stopped after %d s' % args.timeout
    if status == 0:
        return 'survived', last_line(log)

    # the test runner names each failed test, and one stopped at its own limit failed no check
    if failures:
        checked = [failure for failure in failures
                   if any(int(match.group(2)) for match in CLOSING.finditer(failure))]
        if checked:
            return 'killed', '%d tests failed, first %s' % (len(failures),
                                                           checked[0].split(' (log')[0])
        if all(failure.startswith('timed out after') for failure in failures):
            return 'time-out', '%d tests %s' % (len(failures), failures[0].split(' (log')[0])
        return 'build error', 'no failed test reported a failed check: ' + failures[0][:80]
    if closing:
        return 'killed', closing[-1].group(0).strip()
    checks = [match for match in CHECKS.finditer(output) if int(match.group(2))]
    if checks:
        return 'killed', checks[0].group(0).strip()

    # a unit testbench that stops at a failed design assertion prints no closing line,
    # and some keep the output of each run in a log of their own under the build folder
    assertion = ASSERTION.search(output) or run_assertion(folder, started)
    if assertion:
        return 'killed', 'assertion failed in ' + assertion.group(1)[:80]
    return 'build error', 'test ended without a failed check: ' + last_line(log)


def run_assertion(folder, started):
    """First failed design assertion in a log written under the copy's build folder during the test."""
    for base, _, names in os.walk(os.path.join(folder, 'build')):
        for name in sorted(names):
            path = os.path.join(base, name)
            if not name.endswith('.log') or os.path.getmtime(path) < started:
                continue
            with open(path, errors='replace') as text:
                assertion = ASSERTION.search(text.read())
            if assertion:
                return assertion
    return None


def baseline(test, index, args):
    """The row's test on an unchanged copy, which must pass."""
    folder = os.path.join(args.work, 'baseline-%d' % index)
    make_copy(folder, args.cases)
    outcome, note = run_test(folder, {'test': test}, args)
    return outcome == 'survived', note


def mutant(row, args):
    started = time.time()
    folder = os.path.join(args.work, row['id'])
    result = {'row': row, 'note': ''}
    make_copy(folder, args.cases)

    # one-line change, only where the old text still stands
    path = os.path.join(folder, row['file'])
    lines = open(path).read().split('\n') if os.path.exists(path) else []
    number = find_line(lines, row)
    if number is None:
        result.update(result='line gone', seconds=time.time() - started,
                      note='old text not found in %s' % row['file'])
        shutil.rmtree(folder, ignore_errors=True)
        return result
    if number != int(row['line']):
        result['note'] = 'line moved to %d; ' % number
    if row['id'] in args.proofs:
        shutil.copytree(os.path.join(folder, 'rtl'), os.path.join(folder, 'build', 'proof', 'gold'))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row['new']
    with open(path, 'w') as changed:
        changed.write('\n'.join(lines))

    if not build_check(folder, row['file'], os.path.join(folder, 'build-check.log')):
        result.update(result='build error', seconds=time.time() - started,
                      note=result['note'] + last_line(os.path.join(folder, 'build-check.log'),
                                                      '%Error'))
        return result

    outcome, note = run_test(folder, row, args)

    # a survivor listed with a proof passes only when the proof passes in the same copy
    if outcome == 'survived' and row['id'] in args.proofs:
        proved, proof_note = run_proof(folder, row, args.proofs[row['id']], args)
        outcome = 'proved' if proved else outcome
        note = proof_note if proved else note + '; ' + proof_note
    result.update(result=outcome, seconds=time.time() - started, note=result['note'] + note)
    if outcome in ('killed', 'proved') and not args.keep:
        shutil.rmtree(os.path.join(folder, 'build'), ignore_errors=True)
    return result


def read_list(path):
    if not os.path.exists(path):
        sys.exit('error: %s is missing, so nothing is selected' % path)
    with open(path) as text:
        return [line.split('#')[0].strip() for line in text
                if line.split('#')[0].strip()]


def read_waivers(path):
    waivers = {}
    for row in read_table(path):
        if not row.get('reason', '').strip():
            sys.exit('error: waiver %s in %s has no reason' % (row.get('id'), path))
        waivers[row['id']] = row['reason'].strip()
    if len(waivers) > 2:
        sys.exit('error: %s waives %d mutants, at most two are allowed' % (path, len(waivers)))
    return waivers


def read_proofs(path):
    proofs = {}
    for row in read_table(path):
        if not row.get('proof', '').strip() or not row.get('reason', '').strip():
            sys.exit('error: row %s of %s needs a proof and a reason' % (row.get('id'), path))
        proofs[row['id']] = row['proof'].strip()
    return proofs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--table', default=os.path.join(HERE, 'mutants.tsv'))
    parser.add_argument('--waivers', default=os.path.join(HERE, 'waivers.tsv'))
    parser.add_argument('--proofs', default=os.path.join(HERE, 'equivalent.tsv'),
                        help='rows proved equivalent, with the proof that runs when the test passes')
    parser.add_argument('--unit', action='append', default=[], help='run the rows of this unit')
    parser.add_argument('--units-file', help='run the rows of the units listed in this file')
    parser.add_argument('--id', action='append', default=[], help='run this row')
    parser.add_argument('--ids-file', help='run the rows listed in this file, which must cover '
                        'every unit of the table')
    parser.add_argument('--work', default=os.path.join(ROOT, 'build', 'mutants'))
    parser.add_argument('--timeout', type=int, default=1800, help='wall clock limit a mutant, s')
    parser.add_argument('--jobs', type=int, default=0,
                        help='mutants run at once, by default one per core')
    parser.add_argument('--cache', help='compiler cache folder shared by the copies')
    parser.add_argument('--cases', help='generated test cases, with their stamp, to seed each copy')
    parser.add_argument('--command', help='shell command run in the copy instead of the row test; '
                        '{test} stands for the test column')
    parser.add_argument('--keep', action='store_true', help='keep the build of killed mutants')
    parser.add_argument('--no-baseline', action='store_true',
                        help='skip the run of each test on an unchanged copy')
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)

    if not os.path.exists(args.table):
        sys.exit('error: %s is missing, so no mutant can run' % args.table)
    rows = read_table(args.table)
    waivers = read_waivers(args.waivers) if os.path.exists(args.waivers) else {}
    args.proofs = read_proofs(args.proofs) if os.path.exists(args.proofs) else {}
    units = list(args.unit)
    if args.units_file:
        units += read_list(args.units_file)
    for unit in units:
        if not any(row['unit'] == unit for row in rows):
            sys.exit('error: %s has no rows for unit %s' % (args.table, unit))
    if args.ids_file:
        listed = read_list(args.ids_file)
        missing = sorted({row['unit'] for row in rows} - {row['unit'] for row in rows
                                                          if row['id'] in listed})
        if missing:
            sys.exit('error: %s has no row of unit %s' % (args.ids_file, ', '.join(missing)))
        args.id += listed
    for identifier in args.id:
        if not any(row['id'] == identifier for row in rows):
            sys.exit('error: %s has no row %s' % (args.table, identifier))
    selected = [row for row in rows if row['unit'] in units or row['id'] in args.id]
    if not units and not args.id and not args.units_file and not args.ids_file:
        selected = rows
    if not selected:
        print('no units selected')
        print('0 passed, 0 failed')
        return 0

    os.makedirs(args.work, exist_ok=True)
    cores = len(os.sched_getaffinity(0))
    if args.jobs < 0:
        parser.error('--jobs must not be negative')
    if args.jobs == 0:
        args.jobs = cores
    if args.cases:
        args.cases = os.path.abspath(args.cases)

    # compile and test jobs of each mutant share the cores, and the copies share one cache
    share = str(max(1, cores // args.jobs))
    jobs = ('DV_JOBS', 'DV_TEST_JOBS', 'QRD_JOBS', 'QRD_TEST_JOBS', 'STEP_JOBS', 'QRD_RSQRT_JOBS',
            'DMRS_JOBS', 'DMRS_TEST_JOBS', 'DMRS_SEQ_BUILD_JOBS')
    for name in jobs:
        os.environ.setdefault(name, share)
    if args.cache:
        os.environ['CCACHE_DIR'] = os.path.abspath(args.cache)
    broken = {}
    if not args.no_baseline:
        tests = sorted({row['test'] for row in selected})
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            outcomes = list(pool.map(lambda pair: baseline(pair[1], pair[0], args), enumerate(tests)))
        for test, (passes, note) in zip(tests, outcomes):
            print('baseline %s: %s' % (test, 'passed' if passes else 'FAILED, ' + note), flush=True)
            if not passes:
                broken[test] = note
    results = [{'row': row, 'result': 'baseline failed', 'seconds': 0, 'note': broken[row['test']]}
               for row in selected if row['test'] in broken]
    runnable = [row for row in selected if row['test'] not in broken]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results += list(pool.map(lambda row: mutant(row, args), runnable))
    results.sort(key=lambda result: selected.index(result['row']))

    print('%-5s %-7s %-8s %-32s %-10s %-18s %6s  %s' %
          ('id', 'unit', 'kind', 'line', 'operator', 'result', 'time', 'note'))
    passed = failed = 0
    for result in results:
        row = result['row']
        outcome = result['result']
        if outcome in ('killed', 'proved'):
            passed += 1
        elif row['id'] in waivers:
            outcome += ' (waived)'
        else:
            failed += 1
        print('%-5s %-7s %-8s %-32s %-10s %-18s %5.0fs  %s' %
              (row['id'], row['unit'], row['kind'], '%s:%s' % (row['file'], row['line']),
               row['operator'], outcome, result['seconds'], result['note']))
    for identifier, reason in sorted(waivers.items()):
        if any(result['row']['id'] == identifier for result in results):
            print('waived %s: %s' % (identifier, reason))
    gone = [result['row']['id'] for result in results if result['result'] == 'line gone']
    if gone:
        print('line gone: %s (retire each with draw.py --remove ID --reason \'line gone\', '
              'then draw the replacements)' % ' '.join(gone))
    print('%d passed, %d failed' % (passed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
