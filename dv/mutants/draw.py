#!/usr/bin/env python3
"""Draw RTL lines for the mutant table, or retire a row from it."""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..'))

UNITS = [
    ('ctx', ['nks_ctx*.sv', 'nks_admit.sv']),
    ('babai', ['nks_babai*.sv']),
    ('expand', ['nks_expand*.sv']),
    ('cancel', ['nks_cancel*.sv']),
    ('merge', ['nks_merge*.sv']),
    ('llr', ['nks_llr*.sv']),
    ('out', ['nks_out*.sv', 'nks_ram_1r1w.sv']),
    ('top', ['nks_top.sv', 'nks_lane.sv']),
    ('qrd_regs', ['nks_qrd_regs.sv']),
    ('qrd_load', ['nks_qrd_load.sv']),
    ('qrd_ring', ['nks_qrd_ring.sv']),
    ('qrd_step', ['nks_qrd_step.sv']),
    ('qrd_rsqrt', ['nks_qrd_rsqrt.sv']),
    ('qrd_form', ['nks_qrd_form.sv']),
    ('qrd_apply', ['nks_qrd_apply.sv']),
    ('qrd_out', ['nks_qrd_out.sv']),
    ('qrd_top', ['nks_qrd_top.sv']),
    ('dmrs_regs', ['nks_dmrs_regs.sv']),
    ('dmrs_job', ['nks_dmrs_job.sv']),
    ('dmrs_seq', ['nks_dmrs_seq.sv']),
    ('dmrs_despread', ['nks_dmrs_despread*.sv']),
    ('dmrs_noise', ['nks_dmrs_noise.sv']),
    ('dmrs_smooth', ['nks_dmrs_smooth.sv']),
    ('dmrs_out', ['nks_dmrs_out.sv']),
    ('dmrs_top', ['nks_dmrs_top.sv']),
]

UNIT_TESTS = {
    'merge': 'Makefile:merge-test',
    'qrd_step': 'dv/qrd/step/step.mk:qrd-step-test',
    'qrd_rsqrt': 'dv/qrd/model/model.mk:qrd-rsqrt-test',
    'dmrs_job': 'dv/dmrs/seq/seq.mk:dmrs-seq-test',
    'dmrs_seq': 'dv/dmrs/seq/seq.mk:dmrs-seq-test',
}
TOP_TEST = 'dv/dv.mk:test-verilator-small DV_TESTS=dv/mutants/top_tests.list'
QRD_TOP_TEST = 'dv/qrd/qrd.mk:qrd-test-verilator-small QRD_TESTS=dv/mutants/qrd_top_tests.list'
DMRS_TOP_TEST = 'dv/dmrs/dmrs.mk:dmrs-test-verilator-small DMRS_TESTS=dv/mutants/dmrs_top_tests.list'

COLUMNS = ['id', 'unit', 'file', 'line', 'kind', 'operator', 'old', 'new', 'test']
REASONS = ('build error', 'line gone')
HEADER = [
    '# Deliberate test bugs. run.py applies each row to a copy of the sources '
    'under the build folder and runs its test, which must fail.',
    '# The sources themselves are never changed. Rows are only added, and a row '
    'is retired to removed.tsv when it does not build or its line is gone.',
]

CONTROL_WORDS = {
    'state', 'valid', 'ready', 'tvalid', 'tready', 'tlast', 'last', 'first', 'en',
    'enable', 'count', 'counter', 'cnt', 'ptr', 'pointer', 'index', 'addr', 'credit',
    'credits', 'space', 'push', 'pop', 'admit', 'bind', 'close', 'open', 'free', 'busy',
    'full', 'empty', 'filled', 'occupied', 'done', 'start', 'stall', 'held', 'staged',
    'retire', 'retiring', 'filling', 'token', 'live', 'dead', 'slot', 'bank', 'sel',
    'select', 'phase', 'cycle', 'wait', 'irq', 'mask', 'err', 'error', 'stale',
    'unmatched', 'poisoned', 'fault', 'release', 'alloc', 'oldest', 'younger', 'found',
    'match', 'vid', 'write', 'read', 'wen', 'ren', 'we', 'accept', 'req', 'ack', 'grant',
    'load', 'loading', 'clear', 'take', 'discard', 'framing', 'here', 'run', 'rst', 'reset',
    'penable', 'psel', 'pwrite', 'pready', 'pslverr', 'go',
}

DECLARATION = re.compile(
    r'\s*(?:(?:const|var|automatic|static|localparam|parameter|typedef|genvar|input|output|'
    r'inout|logic|wire|reg|bit|byte|int|integer|shortint|longint|function|endfunction|task|'
    r'endtask|module|endmodule|package|endpackage|import|export|interface|endinterface|'
    r'modport|struct|enum|union)\b|(?:\w+::)?\w+_[te]\s+[A-Za-z_])')
EXCLUDED = re.compile(
    r'\b(?:assert|assume|cover|property|sequence|initial|final)\b|unused|!\s*rst_n\b|'
    r'\bbegin\s*:\s*g_|'
    r'\$(?:display|error|'
    r'fatal|warning|info|write)|"|\t')
CONTINUES = tuple('(,&|+-*?=<>^~!{')
OPERAND_END = set('abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789_)]}\'')

PRECEDENCE = {
    '*': 11, '/': 11, '%': 11, '+': 10, '-': 10, '<<': 9, '>>': 9, '<<<': 9, '>>>': 9,
    '<': 8, '<=': 8, '>': 8, '>=': 8, '==': 7, '!=': 7, '===': 7, '!==': 7, '&': 6,
    '^': 5, '~^': 5, '|': 4, '&&': 3, '||': 2,
}
BINARY = re.compile(r'<<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||~\^|[-+*/%<>&^|]')


class Line:
    """One line of code with the masks the operators respect."""

    def __init__(self, code, continuation):
        self.code = code
        self.depth = []
        self.bracket = []
        depth = bracket = 0
        for ch in code:
            if ch in ')]}':
                depth -= 1
            if ch == ']':
                bracket -= 1
            self.depth.append(depth)
            self.bracket.append(bracket)
            if ch in '([{':
                depth += 1
            if ch == '[':
                bracket += 1
        self.balanced = depth == 0 and min(self.depth, default=0) >= 0
        self.expr = [True] * len(code)
        self.target = [False] * len(code)
        self.assign = None
        self.rhs = None

        # event controls, loop headers and cast widths
        for match in re.finditer(r'@\s*\(|@\*|\bfor\s*\(|\((?=[^()]*\)\')', code):
            end = self.closing(match.end() - 1) if code[match.end() - 1] == '(' else match.end() - 1
            end = len(code) - 1 if end is None else end
            for i in range(match.start(), end + 1):
                self.expr[i] = False

        if continuation:
            return
        self.assign = self.find_assignment()
        if self.assign is None:
            match = re.match(r'\s*return\b', code)
            if match:
                self.rhs = match.end()
            return
        position, length = self.assign
        start = self.target_start(position)
        for i in range(start, position + length):
            self.expr[i] = False
            self.target[i] = i < position
        self.rhs = position + length

    def closing(self, open_at):
        for i in range(open_at + 1, len(self.code)):
            if self.code[i] == ')' and self.depth[i] == self.depth[open_at]:
                return i
        return None

    def find_assignment(self):
        code = self.code
        i = 0
        while i < len(code):
            if self.depth[i] != 0 or not self.expr[i]:
                i += 1
                continue
            if code.startswith('<=', i) and not code.startswith('<<', i - 1 if i else 0):
                return i, 2
            if code[i] == '=':
                before = code[i - 1] if i else ''
                after = code[i + 1] if i + 1 < len(code) else ''
                if after == '=' or before in '=!<>':
                    i += 2
                    continue
                if before in '+-*/%&|^':
                    return i - 1, 2
                return i, 1
            i += 1
        return None

    def target_start(self, position):
        start = len(self.code) - len(self.code.lstrip())
        for i in range(position):
            if self.depth[i] != 0:
                continue
            if self.code[i] in ');':
                start = i + 1
            elif self.code[i] == ':' and ':' not in (self.code[i - 1:i], self.code[i + 1:i + 2]):
                start = i + 1
            else:
                for word in ('else', 'begin', 'assign'):
                    if re.match(r'\b%s\b' % word, self.code[i:]) and (i == 0 or not (
                            self.code[i - 1].isalnum() or self.code[i - 1] == '_')):
                        start = i + len(word)
        return start

    def free(self, start, end, bracket_ok=True):
        return all(self.expr[i] and (bracket_ok or self.bracket[i] == 0)
                   for i in range(start, end))

    def binary(self, i):
        before = self.code[:i].rstrip()
        return bool(before) and before[-1] in OPERAND_END

    def swap(self, i, old, new):
        return self.code[:i] + new + self.code[i + len(old):]

    def operand_end(self, i):
        code = self.code
        while i < len(code) and code[i] == ' ':
            i += 1
        while i < len(code) and code[i] in '!~-+&|^':
            i += 1
        start = i
        while i < len(code):
            ch = code[i]
            if ch in '([{':
                i = self.group_end(i)
                if i is None:
                    return None
            elif ch.isalnum() or ch in "_.$'":
                i += 1
            elif code.startswith('::', i):
                i += 2
            else:
                break
        return i if i > start else None

    def group_end(self, open_at):
        for i in range(open_at + 1, len(self.code)):
            if self.depth[i] == self.depth[open_at] and self.code[i] in ')]}':
                return i + 1
        return None

    def tokens(self, bracket_ok=True):
        """Binary operators in the mutable region, as (position, text)."""
        found = []
        for match in BINARY.finditer(self.code):
            i, text = match.start(), match.group()
            after = self.code[match.end():match.end() + 1]
            if not self.free(i, match.end(), bracket_ok) or not self.binary(i):
                continue
            if after in ('=', '>') and text not in ('<=', '>=', '==', '!='):
                continue
            if text in '+-' and after in ('+', '-', ':'):
                continue
            if text == '|' and after == '-':
                continue
            if self.assign and i == self.assign[0]:
                continue
            found.append((i, text))
        return found


def op_equality(line):
    for i, text in line.tokens():
        swap = {'==': '!=', '!=': '==', '===': '!==', '!==': '==='}.get(text)
        if swap:
            return line.swap(i, text, swap)
    return None


def op_relation(line):
    for i, text in line.tokens():
        swap = {'<': '<=', '<=': '<', '>': '>=', '>=': '>'}.get(text)
        if swap:
            return line.swap(i, text, swap)
    return None


def op_arithmetic(line):
    for i, text in line.tokens(bracket_ok=False):
        if text in ('+', '-'):
            return line.swap(i, text, '-' if text == '+' else '+')
    return None


def op_logic(line):
    swaps = {'&&': '||', '||': '&&', '&': '|', '|': '&'}
    for i, text in line.tokens():
        if text in swaps:
            return line.swap(i, text, swaps[text])
    return None


def op_invert(line):
    code = line.code
    for match in re.finditer(r'\bif\s*\(', code):
        open_at = match.end() - 1
        close = line.closing(open_at)
        if close is not None and line.free(match.start(), close + 1):
            condition = code[open_at + 1:close]
            return code[:open_at + 1] + '!(' + condition + ')' + code[close:]
    if line.rhs is None:
        return None
    for q in range(line.rhs, len(code)):
        if code[q] != '?' or not line.expr[q]:
            continue
        start = line.rhs
        for j in range(q - 1, line.rhs - 1, -1):
            if line.depth[j] < line.depth[q] or (line.depth[j] == line.depth[q]
                                                 and code[j] in ',?:'):
                start = j + 1
                break
        condition = code[start:q].strip()
        if condition:
            lead = code[start:q][:len(code[start:q]) - len(code[start:q].lstrip())]
            return code[:start] + lead + '!(' + condition + ') ' + code[q:]
        return None
    return None


LITERAL = re.compile(r"(?P<fill>(?<![\w'])'[01](?!\w))|"
                     r"(?P<sized>\b\d+'[sS]?(?P<base>[bBdDhHoO])(?P<digits>[0-9a-fA-F_]+)\b)|"
                     r"(?P<plain>(?<![\w.'$])\d+(?![\w.'{]))")


def flip(match):
    if match.group('fill'):
        return "'1" if match.group() == "'0" else "'0"
    if match.group('plain'):
        return str(int(match.group()) ^ 1)
    base = {'b': 2, 'o': 8, 'd': 10, 'h': 16}[match.group('base').lower()]
    digits = match.group('digits').replace('_', '')
    value = int(digits, base) ^ 1
    text = {2: format(value, 'b'), 8: format(value, 'o'), 10: str(value), 16: format(value, 'x')}
    head = match.group()[:match.start('digits') - match.start()]
    return head + text[base].zfill(len(digits) if base != 10 else 1)


def op_constant(line):
    for match in LITERAL.finditer(line.code):
        if line.free(match.start(), match.end(), bracket_ok=False):
            return line.code[:match.start()] + flip(match) + line.code[match.end():]
    return None


def op_drop(line):
    for i, text in reversed(line.tokens(bracket_ok=False)):
        if text not in ('&&', '||', '+', '-', '&', '|', '^'):
            continue
        end = line.operand_end(i + len(text))
        while end is not None:
            rest = line.code[end:]
            match = BINARY.match(rest.lstrip())
            if not match or PRECEDENCE[match.group()] <= PRECEDENCE[text]:
                break
            end = line.operand_end(end + len(rest) - len(rest.lstrip()) + match.end())
        if end is None or not line.free(i, end, bracket_ok=False):
            continue
        return line.code[:i].rstrip() + line.code[end:]
    return None


def op_index(line):
    for match in re.finditer(r'\[\s*(\d+)\s*\]', line.code):
        if all(line.expr[i] or line.target[i] for i in range(match.start(), match.end())):
            value = int(match.group(1))
            return (line.code[:match.start(1)] + str(value - 1 if value else 1) +
                    line.code[match.end(1):])
    return None


def op_stuck(line):
    if line.assign is None or not line.code.rstrip().endswith(';') or not line.balanced:
        return None
    end = len(line.code.rstrip()) - 1
    if line.depth[end] != 0:
        return None
    value = line.code[line.rhs:end].strip()
    if not value:
        return None
    zero = re.fullmatch(r"'0|0|\d+'[bdh]0+", value)
    return line.code[:line.rhs] + (" '1" if zero else " '0") + line.code[end:]


def op_shift(line):
    swaps = {'<<<': '>>>', '>>>': '<<<', '<<': '>>', '>>': '<<'}
    for i, text in line.tokens():
        if text in swaps:
            return line.swap(i, text, swaps[text])
    return None


OPERATORS = [
    ('equality', op_equality),
    ('relation', op_relation),
    ('arithmetic', op_arithmetic),
    ('logic', op_logic),
    ('invert', op_invert),
    ('constant', op_constant),
    ('drop', op_drop),
    ('index', op_index),
    ('shift', op_shift),
]
FALLBACK = ('stuck', op_stuck)


def words(text):
    return {part.lower() for name in re.findall(r'[A-Za-z_]\w*', text)
            for part in name.split('_') if part}


def kind_of(line):
    text = line.code[:line.assign[0]] if line.assign is not None else line.code
    while re.search(r'\[[^\[\]]*\]', text):
        text = re.sub(r'\[[^\[\]]*\]', '', text)
    return 'control' if words(text) & CONTROL_WORDS else 'data'


def candidates(path):
    """Mutable lines of one file: (line number, text, kind, code, comment, Line)."""
    found = []
    skip = []
    in_comment = False
    previous = ''
    declared = False
    with open(path) as source:
        lines = source.read().split('\n')
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        directive = re.match(r'`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)', stripped)
        if directive:
            word, name = directive.groups()
            if word in ('ifdef', 'ifndef'):
                skip.append([name == 'SYNTHESIS', name == 'SYNTHESIS' and word == 'ifndef'])
            elif word == 'else' and skip and skip[-1][0]:
                skip[-1][1] = not skip[-1][1]
            elif word == 'endif' and skip:
                skip.pop()
            continue
        code = text
        if in_comment:
            end = code.find('*/')
            if end < 0:
                continue
            code = ' ' * (end + 2) + code[end + 2:]
            in_comment = False
        while '/*' in code:
            start = code.find('/*')
            end = code.find('*/', start + 2)
            if end < 0:
                code = code[:start]
                in_comment = True
                break
            code = code[:start] + ' ' * (end + 2 - start) + code[end + 2:]
        comment = ''
        if '//' in code:
            comment = text[code.find('//'):]
            code = code[:code.find('//')]
        code = code.rstrip()
        if not code.strip() or code.lstrip().startswith('`'):
            continue
        continuation = previous.endswith(CONTINUES)
        previous = code

        # a declaration split over lines, such as a localparam concatenation, stays whole
        declared = bool(DECLARATION.match(code)) or (continuation and declared)
        if any(hidden for _, hidden in skip) or declared or EXCLUDED.search(text):
            continue
        line = Line(code, continuation)
        if any(op(line) not in (None, code) for _, op in OPERATORS + [FALLBACK]):
            found.append((number, stripped, kind_of(line), code, comment, line))
    return found


def mutate(line, first):
    """First operator that changes the line, from the given position round, else stuck-at."""
    for step in range(len(OPERATORS) + 1):
        name, op = OPERATORS[(first + step) % len(OPERATORS)] if step < len(OPERATORS) else FALLBACK
        new = op(line)
        if new is not None and new != line.code:
            return name, new
    return None, None


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as table:
        header = None
        for text in table.read().splitlines():
            if not text.strip() or text.startswith('#'):
                continue
            fields = text.split('\t')
            if header is None:
                header = fields
                continue
            rows.append(dict(zip(header, fields)))
    return rows


def write_table(path, rows, columns, header):
    with open(path, 'w') as table:
        for text in header:
            table.write(text + '\n')
        table.write('\t'.join(columns) + '\n')
        for row in rows:
            table.write('\t'.join(str(row[column]) for column in columns) + '\n')


def random_source(seed):
    source = tempfile.NamedTemporaryFile(delete=False)
    with source:
        for block in range(1 << 15):
            source.write(hashlib.sha256(('%s:%d' % (seed, block)).encode()).digest())
    return source.name


def shuffle(items, seed):
    source = random_source(seed)
    try:
        result = subprocess.run(['shuf', '--random-source=' + source],
                                input='\n'.join(items) + '\n', capture_output=True, text=True,
                                check=True)
    finally:
        os.unlink(source)
    return result.stdout.splitlines()


def row_number(identifier):
    return int(identifier.lstrip('M'))


def test_of(unit):
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit]
    if unit.startswith('dmrs_'):
        return DMRS_TOP_TEST
    return QRD_TOP_TEST if unit.startswith('qrd_') else TOP_TEST


def draw(args):
    table = os.path.abspath(args.table)
    removed_path = os.path.join(os.path.dirname(table), 'removed.tsv')
    rows = read_table(table)
    removed = read_table(removed_path)
    used = {(row['file'], row['old']) for row in rows + removed}
    next_id = 1 + max([row_number(row['id']) for row in rows + removed], default=0)

    known = [unit for unit, _ in UNITS]
    for unit in args.unit:
        if unit not in known:
            sys.exit('error: no unit %s, the units are %s' % (unit, ' '.join(known)))
    pool = {}
    for unit, patterns in UNITS:
        if args.unit and unit not in args.unit:
            continue
        paths = sorted({path for pattern in patterns
                        for path in glob.glob(os.path.join(ROOT, args.rtl, pattern))})
        for path in paths:
            relative = os.path.relpath(path, ROOT)
            for found in candidates(path):
                if (relative, found[1]) not in used:
                    pool['%s:%d' % (relative, found[0])] = (unit, relative) + found
    if not pool:
        sys.exit('error: no mutable lines under %s' % args.rtl)

    control = sum(row['kind'] == 'control' for row in rows)
    wanted = {'control': (args.count + 1) // 2 - control,
              'data': args.count // 2 - (len(rows) - control)}
    if max(wanted.values()) <= 0:
        print('%s already holds %d rows, nothing drawn' % (args.table, len(rows)))
        return 0

    # one shuf over every line, then units in turn, the turn running on from one kind to the next
    order = shuffle(sorted(pool), '%s:%d' % (args.seed, next_id))
    turn = []
    for key in order:
        if pool[key][0] not in turn:
            turn.append(pool[key][0])
    chosen = []
    after = 0
    for kind, count in wanted.items():
        queues = {unit: [key for key in order if pool[key][0] == unit and pool[key][4] == kind]
                  for unit in turn[after:] + turn[:after]}
        while count > 0 and any(queues.values()):
            for unit in list(queues):
                if count > 0 and queues[unit]:
                    chosen.append(queues[unit].pop(0))
                    count -= 1
                    after = (turn.index(unit) + 1) % len(turn)
        if count > 0:
            print('warning: only %d %s lines could be drawn' % (wanted[kind] - count, kind),
                  file=sys.stderr)

    unit_order = [unit for unit, _ in UNITS]
    chosen.sort(key=lambda key: (unit_order.index(pool[key][0]), pool[key][1], pool[key][2]))
    for key in chosen:
        unit, relative, line_number, text, kind, code, comment, line = pool[key]
        identifier = 'M%02d' % next_id
        operator, new = mutate(line, next_id - 1)
        new = (new + (' ' + comment if comment else '')).strip()
        rows.append({'id': identifier, 'unit': unit, 'file': relative, 'line': line_number,
                     'kind': kind, 'operator': operator, 'old': text, 'new': new,
                     'test': test_of(unit)})
        next_id += 1
        print('%s %-7s %-7s %s:%d %s' % (identifier, unit, kind, relative, line_number, operator))
    write_table(table, rows, COLUMNS, HEADER)
    print('%s: %d rows added, %d in all' % (args.table, len(chosen), len(rows)))
    update_ci_rows(table, rows)
    return 0


def remove(args):
    table = os.path.abspath(args.table)
    removed_path = os.path.join(os.path.dirname(table), 'removed.tsv')
    rows = read_table(table)
    for identifier in args.remove:
        if not any(row['id'] == identifier for row in rows):
            sys.exit('error: %s has no row %s' % (args.table, identifier))
    keep = [row for row in rows if row['id'] not in args.remove]
    gone = [dict(row, reason=args.reason) for row in rows if row['id'] in args.remove]
    write_table(table, keep, COLUMNS, HEADER)
    write_table(removed_path, read_table(removed_path) + gone, COLUMNS + ['reason'],
                ['# Rows retired from mutants.tsv, with the reason.'])
    for row in gone:
        print('%s retired (%s)' % (row['id'], args.reason))
    update_ci_rows(table, keep)
    return 0


def update_ci_rows(table, rows):
    """Keep the CI rows in the table, and give every unit a control and a data row where it has one."""
    path = os.path.join(os.path.dirname(table), 'ci_rows.txt')
    if not os.path.exists(path):
        return
    with open(path) as text:
        lines = text.read().splitlines()
    present = {row['id'] for row in rows}
    waivers = {row['id'] for row in read_table(os.path.join(os.path.dirname(table), 'waivers.tsv'))}
    kept = [line for line in lines if line.split('#')[0].strip() in present
            or not line.split('#')[0].strip()]
    listed = {line.split('#')[0].strip() for line in kept}
    by_id = {row['id']: row for row in rows}
    covered = {(by_id[i]['unit'], by_id[i]['kind']) for i in listed if i in by_id}
    added = []
    for row in sorted(rows, key=lambda row: row_number(row['id'])):
        if (row['unit'], row['kind']) not in covered and row['id'] not in waivers:
            covered.add((row['unit'], row['kind']))
            added.append(row['id'])
    dropped = [line.strip() for line in lines if line not in kept]
    if dropped or added:
        with open(path, 'w') as text:
            text.write('\n'.join(kept + added) + '\n')
        print('%s: %s dropped, %s added' % (os.path.relpath(path, ROOT),
                                            ' '.join(dropped) or 'none', ' '.join(added) or 'none'))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--table', default=os.path.join(ROOT, 'dv', 'mutants', 'mutants.tsv'))
    parser.add_argument('--rtl', default='rtl', help='source folder, relative to the repository')
    parser.add_argument('--count', type=int, default=30, help='rows the table should hold')
    parser.add_argument('--seed', default='1')
    parser.add_argument('--unit', action='append', default=[],
                        help='draw from this unit only (repeatable), by default from every unit')
    parser.add_argument('--remove', metavar='ID', action='append',
                        help='retire this row instead of drawing (repeatable)')
    parser.add_argument('--reason', choices=REASONS)
    args = parser.parse_args()
    if args.remove:
        if not args.reason:
            parser.error('--remove needs --reason')
        return remove(args)
    return draw(args)


if __name__ == '__main__':
    sys.exit(main())
