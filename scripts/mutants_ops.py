# =============================================================================
# mutants_ops.py : line classes and fault operators for mutants.sh
# =============================================================================

import re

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
