"""Summarize a mutant run. Every row must be killed or waived, and at most two rows are waived."""
import argparse
import pathlib
import sys

MAX_WAIVERS = 2

parser = argparse.ArgumentParser()
parser.add_argument('--base', nargs='*', default=[], help='result files of the unchanged runs')
parser.add_argument('--rows', nargs='*', default=[], help='result files of the mutant rows')
parser.add_argument('--equivalent', nargs='*', default=[],
                    help='result files of the equivalence proofs of rows in equivalent.tsv')
arguments = parser.parse_args()

failed = 0


def complain(message):
    global failed
    print(message)
    failed += 1


def read_result(path):
    try:
        text = pathlib.Path(path).read_text().strip()
    except OSError:
        return None
    return text.split() if text and '\n' not in text else None


# Unchanged runs
test_seconds = {}
broken_tests = set()
for path in arguments.base:
    fields = read_result(path)
    test = pathlib.Path(path).name.removeprefix('base-')
    if fields is None or len(fields) != 4 or fields[0] != 'base':
        complain(f'no usable result from the unchanged run of {test} ({path})')
        broken_tests.add(test)
        continue
    test_seconds[test] = int(fields[3])
    if fields[2] != 'passed':
        complain(f'{test} is {fields[2]} without a mutant, its rows do not count '
                 f'(log in build/mutants/base/{test}/test.log)')
        broken_tests.add(test)

# Waivers
waiver_file = pathlib.Path(__file__).with_name('waivers.tsv')
waived = {}
for line in waiver_file.read_text().split('\n') if waiver_file.exists() else []:
    if not line or line.startswith('#'):
        continue
    identifier, _, reason = line.partition('\t')
    if not reason.strip():
        complain(f'waiver without a reason: {line}')
    waived[identifier] = reason
if len(waived) > MAX_WAIVERS:
    complain(f'{len(waived)} rows waived, at most {MAX_WAIVERS} are allowed')

# Survivors proved equivalent
equivalent_file = pathlib.Path(__file__).with_name('equivalent.tsv')
listed = {}
for line in equivalent_file.read_text().split('\n') if equivalent_file.exists() else []:
    if not line or line.startswith('#'):
        continue
    identifier, _, reason = line.partition('\t')
    if not reason.strip():
        complain(f'equivalence without a reason: {line}')
    listed[identifier] = reason
proof_failures = {
    'unproved': 'the equiv passes left unproven cells and the miter from reset failed or was undecided',
    'not-logic': 'its line reaches none of the logic that the proof reads (an assertion, a disabled ifdef '
                 'or a function that only assertions call)',
    'gone': 'its line is gone',
    'ambiguous': 'its line has moved and its text is on several lines',
    'timeout': 'the proof timed out',
    'error': 'the proof did not run (parse error, missing row or no cells compared)',
}
proved = set()
for path in arguments.equivalent:
    fields = read_result(path)
    if fields is None or len(fields) not in (2, 3) or fields[1] not in ('proved', *proof_failures):
        complain(f'no usable equivalence result ({path})')
        continue
    if fields[1] == 'proved':
        proved.add(fields[0])
    else:
        complain(f'row {fields[0]} is listed as equivalent but is not proved, {proof_failures[fields[1]]} '
                 f'(log in build/mutants/equivalent/{fields[0]})')
for identifier in listed:
    if identifier in waived:
        complain(f'row {identifier} is both waived and listed as equivalent')

# Mutant rows
counts = dict.fromkeys(['killed', 'waived', 'equivalent', 'survived', 'no-build', 'timeout', 'gone',
                        'ambiguous', 'untested'], 0)
runs = []
for path in arguments.rows:
    fields = read_result(path)
    identifier = pathlib.Path(path).name
    if fields is None or len(fields) != 4 or fields[1] not in counts:
        complain(f'no usable result for row {identifier} ({path})')
        continue
    outcome, test, seconds = fields[1], fields[2], int(fields[3])
    runs.append((seconds, identifier, test))
    if test in broken_tests:
        outcome = 'untested'
    if outcome == 'survived' and identifier in waived:
        outcome = 'waived'
    if outcome == 'survived' and identifier in proved:
        outcome = 'equivalent'
    if outcome == 'killed' and identifier in listed:
        print(f'row {identifier} is killed, its equivalence entry can go')
    if outcome == 'killed' and identifier in waived:
        print(f'row {identifier} is killed, its waiver can go')
    counts[outcome] += 1
    if outcome == 'survived':
        complain(f'survivor: row {identifier} against {test} (log in build/mutants/{identifier}/test.log)')
    elif outcome == 'timeout':
        complain(f'time-out, which is no kill: row {identifier} against {test} after {seconds} s')
    elif outcome == 'untested':
        complain(f'not counted, {test} fails without the mutant: row {identifier}')
    elif outcome in ('no-build', 'gone'):
        complain(f'row {identifier} is {outcome} and leaves the table')
    elif outcome == 'ambiguous':
        complain(f'row {identifier} has moved and its old text is on several lines, '
                 f'its line number needs updating (build/mutants/{identifier}/apply.log)')

print('slowest runs: ' + ', '.join(f'row {identifier} {seconds} s ({test})'
                                    for seconds, identifier, test in sorted(runs, reverse=True)[:5]))
print('unchanged runs: ' + ', '.join(f'{test} {seconds} s' for test, seconds in sorted(test_seconds.items())))
print(', '.join(f'{name} {count}' for name, count in counts.items()))
print(f'mutants: {counts["killed"] + counts["waived"] + counts["equivalent"]} passed, {failed} failed')
sys.exit(1 if failed or not arguments.rows else 0)
