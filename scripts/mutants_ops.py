# =============================================================================
# mutants_ops.py : fault operators and table rows for mutants.sh
# =============================================================================

import glob
import os
import re
import sys

CONTROL_WORDS = re.compile(r'valid|ready|kill|hold|state|_st_q|\bst_q\b|\bif\b|\bcase\b')
COMPARISON = re.compile(r'==|!=|>=|(?<![<\-=])<(?![<=])|(?<![>\-=])>(?![>=])')
SKIP_START = re.compile(
    r'^(module|endmodule|import|input|output|inout|localparam|parameter|typedef|genvar|'
    r'function|endfunction|task|endtask|package|endpackage|interface|endinterface|'
    r'modport|for\b|end\b|begin\b|`|\.|\)|assert|assume|cover|default\b|return\b|'
    r'always_ff|always_comb|always\b|initial|final|automatic)')
SKIP_ANY = re.compile(r'rst_n|\$(error|fatal|display|warning|info|clog2|bits)|#\(|\bunique\b|\bcase\b')
CONSTANT_RHS = re.compile(r"^~?\(?('[01xz]|\d+'[bdh][0-9a-fA-F_]+|\d+|[A-Z][A-Z0-9_]*)\)?;$")
DECLARATION = re.compile(r'^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(=.*)?;$')


def code_of(text):
    return text.split('//')[0].rstrip()


def classify(text):
    code = code_of(text).strip()
    if not code or SKIP_START.match(code) or SKIP_ANY.search(code):
        return None
    if DECLARATION.match(code) and not code.startswith('assign'):
        return None
    if not re.search(r'(?<![=!<>])(<=|=)(?!=)', code) and not code.startswith(('if', 'else if', 'end else if')):
        return None
    start = rhs_start(code)
    if start is not None and CONSTANT_RHS.match(code[start:].strip()) and \
            not re.search(r'\bif\b', code):
        return None
    if COMPARISON.search(code.split('<=', 1)[-1] if '<=' in code else code) or CONTROL_WORDS.search(code):
        return 'control'
    return 'data'


def balanced_end(code, start, opening, closing):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == opening:
            depth += 1
        elif code[index] == closing:
            depth -= 1
            if depth == 0:
                return index
    return None


def term_end(code, start):
    depth = 0
    index = start
    while index < len(code):
        if code.startswith(('&&', '||'), index) and depth == 0:
            break
        char = code[index]
        if char in '([{':
            depth += 1
        elif char in ')]}':
            if depth == 0:
                break
            depth -= 1
        elif char in ';?,' and depth == 0:
            break
        index += 1
    while index > start and code[index - 1] == ' ':
        index -= 1
    return index if code[start:index].strip() else None


def rhs_start(code):
    match = re.search(r'(?<![=!<>])(<=|=)(?!=)', code)
    return None if match is None else match.end()


def op_eq(code):
    if '==' not in code:
        return None
    return code.replace('==', '!=', 1)


def op_lt(code):
    start = rhs_start(code) or 0
    match = COMPARISON.search(code, start)
    while match and match.group(0) not in ('<', '>'):
        match = COMPARISON.search(code, match.end())
    if not match:
        return None
    return code[:match.start()] + match.group(0) + '=' + code[match.end():]


def op_and(code):
    match = re.search(r'(?<!&)&(?![&=])', code)
    if match:
        return code[:match.start()] + '|' + code[match.end():]
    if '&&' in code:
        return code.replace('&&', '||', 1)
    return None


def op_const(code):
    start = rhs_start(code) or 0
    for match in re.finditer(r"(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w'\[])(\d+)(?![\w'\]:])", code[start:]):
        begin, end = start + match.start(), start + match.end()
        if match.group(1):
            width, base = int(match.group(1)), match.group(2)
            value = int(match.group(3).replace('_', ''), {'b': 2, 'd': 10, 'h': 16}[base])
            value = (value + 1) % (1 << width)
            digits = {'b': format(value, 'b'), 'd': str(value), 'h': format(value, 'x')}[base]
            return code[:begin] + f"{width}'{base}{digits}" + code[end:]
        return code[:begin] + str(int(match.group(4)) + 1) + code[end:]
    return None


def op_index(code):
    for match in re.finditer(r'\[', code):
        end = balanced_end(code, match.start(), '[', ']')
        if end is None:
            return None
        inner = code[match.start() + 1:end]
        if ':' in inner or not inner.strip():
            continue
        if re.fullmatch(r'\d+', inner.strip()):
            shifted = str(int(inner) + 1)
        else:
            shifted = f'{inner} + 1'
        return code[:match.start() + 1] + shifted + code[end:]
    return None


def op_drop(code):
    for match in re.finditer(r'\s*(&&|\|\|)', code):
        end = term_end(code, match.end())
        if end is not None:
            return code[:match.start()] + code[end:]
    return None


def op_not(code):
    match = re.search(r'\bif\s*\(', code)
    if match:
        open_paren = match.end() - 1
        close_paren = balanced_end(code, open_paren, '(', ')')
        if close_paren is None:
            return None
        condition = code[open_paren + 1:close_paren]
        return code[:open_paren + 1] + f'!({condition})' + code[close_paren:]
    start = rhs_start(code)
    if start is None or not code.endswith(';'):
        return None
    value = code[start:-1].strip()
    if not value or value.startswith("'{"):
        return None
    return code[:start] + f' ~({value});'


OPERATORS = [
    ('eq', op_eq),
    ('lt', op_lt),
    ('and', op_and),
    ('const', op_const),
    ('index', op_index),
    ('drop', op_drop),
    ('not', op_not),
]


def mutate(name, text):
    code = code_of(text)
    if not code.strip():
        return None
    result = dict(OPERATORS)[name](code)
    if result is None or result == code:
        return None
    return result


# -----------------------------------------------------------------------------
# Rows of the table
# -----------------------------------------------------------------------------
COLUMNS = ['id', 'file', 'line', 'old', 'new', 'unit', 'test', 'waiver']
WAIVER = re.compile(r'^(equivalent|gap): \S')
TOP_TEST = re.compile(r'^test-top:([A-Za-z0-9_]+(,[A-Za-z0-9_]+)*)$')


def normal(text):
    return ' '.join(code_of(text).split())


# The row's own line number is tried first, then the one line anywhere in the
# file with the same code. Spacing and comments are ignored, so that a
# reformat or a reworded comment does not lose the row.
def locate(lines, number, old):
    want = normal(old)
    if not want:
        return None, 'empty original text'
    if 1 <= number <= len(lines) and normal(lines[number - 1]) == want:
        return number, None
    found = [index + 1 for index, text in enumerate(lines) if normal(text) == want]
    if len(found) == 1:
        return found[0], None
    if not found:
        return None, 'original text not found'
    shown = ', '.join(str(number) for number in found[:4])
    more = f' and {len(found) - 4} more' if len(found) > 4 else ''
    return None, f'original text on lines {shown}{more}'


def read_rows(table):
    rows = []
    for text in open(table).read().split('\n'):
        if not text or text.startswith('#') or text.startswith('id\t'):
            continue
        fields = text.split('\t')
        rows.append(dict(zip(COLUMNS, fields + [''] * (len(COLUMNS) - len(fields))),
                         columns=len(fields)))
    return rows


def list_names(pattern_lists, build):
    names = set()
    for path in pattern_lists:
        for text in open(path).read().split('\n'):
            words = text.split()
            if not words or words[0].startswith('#'):
                continue
            only = words[2] if len(words) > 2 and not words[2].startswith('+') else 'all'
            if only in ('all', build):
                names.add(words[0])
    return names


def known_names(path, build):
    names = set()
    for text in open(path).read().split('\n'):
        words = text.split()
        if len(words) >= 2 and not words[0].startswith('#') and words[1] in ('all', build):
            names.add(words[0])
    return names


# One line per row: id, then "ok" and the line the fault goes on, or
# "error" and the reason the row cannot run.
def check_row(row, top_lists, known):
    if row['columns'] not in (len(COLUMNS) - 1, len(COLUMNS)):
        return 'error', f"{row['columns']} columns"
    if not re.fullmatch(r'\d+', row['line']):
        return 'error', f"line column '{row['line']}'"
    if row['waiver'] and not WAIVER.match(row['waiver']):
        return 'error', 'waiver column is neither "equivalent: ..." nor "gap: ..."'
    if normal(row['new']) == normal(row['old']):
        return 'error', 'fault leaves the line unchanged'
    top = TOP_TEST.match(row['test'])
    if row['test'].startswith('test-top') and not top:
        return 'error', f"test column '{row['test']}'"
    if top:
        for name in top.group(1).split(','):
            if name not in top_lists:
                return 'error', f'no top-level test {name} in the main build'
            if name in known:
                return 'error', f'top-level test {name} is a listed known failure'
    try:
        lines = open(row['file']).read().split('\n')
    except OSError:
        return 'error', f"no file {row['file']}"
    number, reason = locate(lines, int(row['line']), row['old'])
    if number is None:
        elsewhere = moved_to(row['file'], row['old'])
        return 'error', reason + (f' (same text at {elsewhere})' if elsewhere else '')
    return 'ok', str(number)


# Where a unit was split, the row's text may now live in another file. That
# is only shown as a hint, because the row's file column must be changed by
# hand.
def moved_to(path, old):
    want = normal(old)
    found = []
    for other in sorted(glob.glob('rtl/**/*.sv', recursive=True)):
        if other == path:
            continue
        for number, text in enumerate(open(other).read().split('\n'), 1):
            if normal(text) == want:
                found.append(f'{other}:{number}')
    return ', '.join(found[:3])


def apply_row(path, number, old, new):
    lines = open(path).read().split('\n')
    number, reason = locate(lines, number, old)
    if number is None:
        return reason
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + new.strip()
    open(path, 'w').write('\n'.join(lines))
    return None


def main(argv):
    mode = argv[1] if len(argv) > 1 else ''
    if mode == 'check':
        table, build, known_list, ids = argv[2], argv[3], argv[4], argv[5].split()
        top_lists = list_names(sorted(glob.glob('dv/tb/tests*.list')), build)
        known = known_names(known_list, build) if os.path.exists(known_list) else set()
        for row in read_rows(table):
            if not ids or row['id'] in ids:
                status, detail = check_row(row, top_lists, known)
                print(f"{row['id']}\t{status}\t{detail}")
        return 0
    if mode == 'apply':
        reason = apply_row(argv[2], int(argv[3]), argv[4], argv[5])
        if reason:
            print(reason, file=sys.stderr)
            return 1
        return 0
    if mode == 'copy':
        # A renamed copy of the row's file with the fault in it, for an
        # equivalence proof against the unchanged module
        table, ident, out_dir = argv[2], argv[3], argv[4]
        rows = [row for row in read_rows(table) if row['id'] == ident]
        if len(rows) != 1:
            print(f'{ident}: {len(rows)} rows in {table}', file=sys.stderr)
            return 1
        row = rows[0]
        text = open(row['file']).read()
        module = row['unit']
        renamed = re.sub(rf'^module {module}\b', f'module {module}_mutant', text, count=1,
                         flags=re.M)
        if renamed == text:
            print(f'{ident}: module {module} not found in {row["file"]}', file=sys.stderr)
            return 1
        out = os.path.join(out_dir, f'{module}_mutant.sv')
        open(out, 'w').write(renamed)
        reason = apply_row(out, int(row['line']), row['old'], row['new'])
        if reason:
            print(f'{ident}: {reason}', file=sys.stderr)
            return 1
        return 0
    if mode == 'relocate':
        table = argv[2]
        out = []
        moved = 0
        for text in open(table).read().split('\n'):
            fields = text.split('\t')
            if text and not text.startswith('#') and not text.startswith('id\t') and len(fields) >= 5:
                try:
                    lines = open(fields[1]).read().split('\n')
                    number, _ = locate(lines, int(fields[2]), fields[3])
                except (OSError, ValueError):
                    number = None
                if number is not None and str(number) != fields[2]:
                    print(f'{fields[0]}: line {fields[2]} -> {number}')
                    fields[2] = str(number)
                    moved += 1
            out.append('\t'.join(fields))
        open(table, 'w').write('\n'.join(out))
        print(f'mutants: {moved} rows moved')
        return 0
    print('usage: mutants_ops.py check|apply|copy|relocate ...', file=sys.stderr)
    return 2


if __name__ == '__main__':
    sys.exit(main(sys.argv))
