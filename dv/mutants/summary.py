"""Summarize a mutant run; a survivor fails unless it is waived in waivers.tsv."""
import pathlib
import sys

base = pathlib.Path(sys.argv[1]).read_text().split('\n')
results = pathlib.Path(sys.argv[2]).read_text().split('\n')
broken_tests = set()
for line in filter(None, base):
    fields = line.split()
    if len(fields) != 3 or fields[0] != 'base':
        print(f'unparsed baseline: {line}')
        broken_tests.add(line)
    elif fields[2] != 'passed':
        print(f'test fails without a mutant, its mutants do not count: {fields[1]}')
        broken_tests.add(fields[1])
waiver_file = pathlib.Path(__file__).with_name('waivers.tsv')
waived = {}
if waiver_file.exists():
    for line in waiver_file.read_text().split('\n'):
        if line and not line.startswith('#'):
            identifier, reason = line.split('\t', 1)
            waived[identifier] = reason

counts = {'killed': 0, 'survived': 0, 'waived': 0, 'no-build': 0, 'gone': 0, 'untested': 0}
failed = 0
for line in filter(None, results):
    fields = line.split()
    outcome = fields[1] if len(fields) > 1 else 'unparsed'
    if outcome == 'survived' and fields[0] in waived:
        outcome = 'waived'
    if len(fields) > 2 and fields[2] in broken_tests:
        outcome = 'untested'
    if outcome not in counts:
        print(f'unparsed result: {line}')
        failed += 1
        continue
    counts[outcome] += 1
    if outcome == 'survived':
        print(f'survivor: {line}')
        failed += 1
    if outcome == 'untested':
        print(f'not counted, its test fails without the mutant: {line}')
        failed += 1
    if outcome in ('no-build', 'gone'):
        print(f'row to remove from the table: {line}')
        failed += 1

print(', '.join(f'{name} {count}' for name, count in counts.items()))
print(f'mutants: {counts["killed"] + counts["waived"]} passed, {failed} failed')
sys.exit(1 if failed else 0)
