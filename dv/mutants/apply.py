"""Write a copy of an RTL file with one mutant row applied, and print the line number used."""
import argparse
import pathlib
import sys

GONE = 3
AMBIGUOUS = 4

parser = argparse.ArgumentParser()
parser.add_argument('source')
parser.add_argument('line', type=int)
parser.add_argument('old')
parser.add_argument('new')
parser.add_argument('output')
parser.add_argument('--module', help='new name of the module in the copy')
arguments = parser.parse_args()

source = pathlib.Path(arguments.source)
lines = source.read_text().split('\n')

# The drawn line, or else the one line that still holds the old text. When the
# line has moved and the text is on several lines, the row needs a new number.
target = arguments.line - 1
if target >= len(lines) or lines[target].strip() != arguments.old:
    hits = [number for number, text in enumerate(lines) if text.strip() == arguments.old]
    if not hits:
        sys.exit(GONE)
    if len(hits) > 1:
        print('old text on lines ' + ', '.join(str(hit + 1) for hit in hits), file=sys.stderr)
        sys.exit(AMBIGUOUS)
    target = hits[0]

indent = lines[target][:len(lines[target]) - len(lines[target].lstrip())]
lines[target] = indent + arguments.new
text = '\n'.join(lines)
if arguments.module:
    text = text.replace(f'module {source.stem}', f'module {arguments.module}', 1)
pathlib.Path(arguments.output).write_text(text)
print(target + 1)
