# =============================================================================
# mutant_copy.py : renamed copy of a mutant row's module
# =============================================================================

import os
import re
import sys

sys.path.insert(0, 'scripts')
from mutants_ops import apply_row, read_rows  # noqa: E402


# The copy takes the module of the row's own file, which is a submodule of
# the row's unit when the fault sits in one.
def main(argv):
    if len(argv) != 4:
        print('usage: mutant_copy.py TABLE ID OUT_DIR', file=sys.stderr)
        return 1
    table, ident, out_dir = argv[1:]
    rows = [row for row in read_rows(table) if row['id'] == ident]
    if len(rows) != 1:
        print(f'{ident}: {len(rows)} rows in {table}', file=sys.stderr)
        return 1
    row = rows[0]
    text = open(row['file']).read()
    found = re.search(r'^module (\w+)\b', text, flags=re.M)
    if not found:
        print(f"{ident}: no module in {row['file']}", file=sys.stderr)
        return 1
    module = found.group(1)
    renamed = re.sub(rf'^module {module}\b', f'module {module}_mutant', text, count=1, flags=re.M)
    out = os.path.join(out_dir, f'{module}_mutant.sv')
    open(out, 'w').write(renamed)
    reason = apply_row(out, int(row['line']), row['old'], row['new'])
    if reason:
        print(f'{ident}: {reason}', file=sys.stderr)
        return 1
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv))
