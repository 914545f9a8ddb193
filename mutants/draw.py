#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

TABLE = 'mutants/table.tsv'
OPERATORS = 'mutants/operators.txt'
FILE_LIST = 'rtl/hs_tlb.f'
UNIT_SEED = '2'
HEADER = ('# Deliberate test bugs. Each row is a one-line fault that mutants/run.sh '
          'applies to a copy of the repository, never to the product.')
COLUMNS = ['id', 'unit', 'file', 'line', 'class', 'operator', 'old', 'new', 'test']

# LINE FILTERS
TYPED_DECLARATION = re.compile(r'^\s*\w+(::\w+)?\s*(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*(,|;)\s*$')
CHECK_WORDS = re.compile(r'\b(assert|assume|cover|property|sequence|endproperty|endsequence)\b|\$(display|error|fatal|warning|info)\b')
DECLARATION = re.compile(r'^\s*(input|output|inout|logic|wire|reg|bit|int|integer|genvar|typedef|import|'
                         r'parameter|module|endmodule|package|endpackage|function|endfunction|task|endtask|'
                         r'endcase|endgenerate|generate)\b')
ENUM_ITEM = re.compile(r'^\s*[A-Z][A-Z0-9_]*\s*=[^;]*$')
CONTROL_HINT = re.compile(r'\bif\b|\bcase\b|\?|==|!=|&&|\|\||<=|\w_nxt\b|\w_r\b|valid|ready')
RESET_IF = re.compile(r'\bif\s*\(\s*[!~]\s*\w*rst_n\w*\s*\)')
RESET_ASSIGN = re.compile(r'^\s*[\w.]+(\[[^\]]*\])*\s*<=\s*[^;]+;\s*$')
ALWAYS = re.compile(r'^\s*always(_ff|_comb|_latch)?\b')
ASSIGN = re.compile(r'^\s*assign\b')
LHS = re.compile(r'^\s*(assign\s+)?[\w.\[\]:+\- \']*?(<=|=)(?!=)')


def code_part(text):
    return text.split('//', 1)[0]


def rhs_start(code):
    match = LHS.match(code)
    return match.end() if match else 0


# OPERATORS
def replace_first(pattern, replacement, code, start=0):
    match = re.compile(pattern).search(code, start)
    if not match:
        return None
    return code[:match.start()] + match.expand(replacement) + code[match.end():]


def invert_if(code, context):
    match = re.search(r'\bif\s*\(', code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == '(':
            depth += 1
        elif code[index] == ')':
            depth -= 1
            if depth == 0:
                inner = code[match.end():index]
                return code[:match.end()] + '!(' + inner + ')' + code[index:]
    return None


def literal_positions(code):
    depth = 0
    pattern = re.compile(r"(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'$])(\d+)(?![\w'.])")
    position = 0
    for match in pattern.finditer(code):
        depth += code.count('[', position, match.start()) - code.count(']', position, match.start())
        position = match.start()
        if depth == 0:
            yield match


def change_constant(code, delta):
    for match in literal_positions(code):
        if match.group(1):
            width = int(match.group(1))
            base = {'d': 10, 'h': 16, 'b': 2}[match.group(3).lower()]
            value = int(match.group(4).replace('_', ''), base) + delta
            if value < 0 or value >= (1 << width):
                continue
            digits = {10: str(value), 16: format(value, 'x'), 2: format(value, 'b')}[base]
            text = f"{match.group(1)}'{match.group(2)}{match.group(3)}{digits}"
        else:
            value = int(match.group(5)) + delta
            if value < 0:
                continue
            text = str(value)
        return code[:match.start()] + text + code[match.end():]
    return None


def swap_suffix(code, context, old, new):
    start = rhs_start(code)
    for match in re.finditer(r'\b(\w+)' + old + r'\b', code[start:]):
        name = match.group(1) + new
        if re.search(r'\b' + name + r'\b', context['file_text']):
            begin = start + match.start()
            return code[:begin] + name + code[start + match.end():]
    return None


OPERATOR_FUNCTIONS = {
    'eq_to_ne': lambda code, context: replace_first(r'(?<![=!<>])==(?!=)', '!=', code),
    'ne_to_eq': lambda code, context: replace_first(r'!=(?!=)', '==', code),
    'and_to_or': lambda code, context: replace_first(r'&&', '||', code),
    'or_to_and': lambda code, context: replace_first(r'\|\|', '&&', code),
    'invert_if': invert_if,
    'lt_to_le': lambda code, context: replace_first(r'(?<![<])<(?![<=])', '<=', code),
    'gt_to_ge': lambda code, context: replace_first(r'(?<![>=\-])>(?![>=])', '>=', code),
    'const_plus_one': lambda code, context: change_constant(code, 1),
    'const_minus_one': lambda code, context: change_constant(code, -1),
    'nxt_to_r': lambda code, context: swap_suffix(code, context, '_nxt', '_r'),
    'r_to_nxt': lambda code, context: swap_suffix(code, context, '_r', '_nxt'),
    'drop_reset': lambda code, context: '' if context['in_reset'] and RESET_ASSIGN.match(code) else None,
    'drop_not': lambda code, context: replace_first(r'!(?!=)', '', code),
    'plus_to_minus': lambda code, context: replace_first(r'(?<![+])\+(?![+:=])', '-', code),
}


def load_operators():
    names = []
    with open(OPERATORS) as handle:
        for line in handle:
            if line.strip():
                name = line.split('\t')[0].strip()
                if name not in OPERATOR_FUNCTIONS:
                    sys.exit(f'draw.py: operator {name} in {OPERATORS} has no implementation')
                names.append(name)
    return names


# CANDIDATE LINES
def count_words(code, word):
    return len(re.findall(r'\b' + word + r'\b', code))


def scan_file(path, operators):
    with open(path) as handle:
        lines = handle.read().split('\n')
    file_text = '\n'.join(lines)
    candidates = []
    unconditional = []
    localparams = {}
    conditionals = 0
    in_checks = False
    in_comment = False
    always_depth = None
    always_pending = False
    reset_depth = None
    reset_pending = False
    depth = 0
    for number, text in enumerate(lines, start=1):
        code = code_part(text)
        if in_comment:
            if '*/' in code:
                code = code.split('*/', 1)[1]
                in_comment = False
            else:
                continue
        if '/*' in code:
            before, _, after = code.partition('/*')
            if '*/' in after:
                code = before + after.split('*/', 1)[1]
            else:
                code = before
                in_comment = True
        stripped = code.strip()

        # Preprocessor branches and assertion sections
        if re.match(r'^`(ifdef|ifndef)\b', stripped):
            conditionals += 1
            continue
        if re.match(r'^`endif\b', stripped):
            conditionals -= 1
            continue
        if stripped.startswith('`'):
            continue
        if re.match(r'^\s*//\s*ASSERTIONS\b', text):
            in_checks = True
        if re.match(r'^\s*endmodule\b', text):
            in_checks = False

        # Always blocks and reset branches
        opened = count_words(code, 'begin') + count_words(code, 'case') + count_words(code, 'casez')
        closed = count_words(code, 'end') + count_words(code, 'endcase')
        line_depth = depth
        if ALWAYS.match(code):
            always_depth = depth
            always_pending = opened == 0
        in_always = always_depth is not None
        if in_always and RESET_IF.search(code):
            reset_depth = depth
            reset_pending = opened == 0
            in_reset = False
        else:
            in_reset = reset_depth is not None and (line_depth > reset_depth or reset_pending)
        depth += opened - closed

        eligible = (stripped and conditionals == 0 and not in_checks and not CHECK_WORDS.search(code)
                    and not DECLARATION.match(code) and not TYPED_DECLARATION.match(code)
                    and not ENUM_ITEM.match(code) and not path.endswith('_pkg.sv'))
        if eligible:
            unconditional.append((number, code))
            localparam = re.match(r'^\s*localparam\b.*?(\w+)\s*=', code)
            if localparam:
                localparams[number] = localparam.group(1)
        if eligible:
            context = {'file_text': file_text, 'in_reset': in_reset}
            applicable = []
            for name in operators:
                mutated = OPERATOR_FUNCTIONS[name](code.rstrip(), context)
                if mutated is not None and mutated.strip() != code.strip():
                    applicable.append((name, mutated.strip()))
            if applicable:
                control = (in_always or ASSIGN.match(code)) and CONTROL_HINT.search(code)
                candidates.append({'file': path, 'line': number, 'old': text.strip(),
                                   'class': 'control' if control else 'other',
                                   'applicable': applicable})

        # Leave finished blocks
        if reset_pending and stripped and not RESET_IF.search(code):
            reset_pending = False
            if opened == 0:
                reset_depth = None
        if (reset_depth is not None and not reset_pending and line_depth > reset_depth
                and line_depth - closed <= reset_depth):
            reset_depth = None
        if always_depth is not None:
            if always_pending and stripped.endswith(';') and depth == always_depth:
                always_depth = None
                reset_depth = None
            elif depth <= always_depth and line_depth > always_depth:
                always_depth = None
                reset_depth = None
            elif always_pending and opened:
                always_pending = False

    # A constant that only synthesis reads cannot be seen by a test.
    def read_in_simulation(name, own):
        return any(re.search(r'\b' + name + r'\b', code) for number, code in unconditional if number != own)
    return [candidate for candidate in candidates
            if candidate['line'] not in localparams
            or read_in_simulation(localparams[candidate['line']], candidate['line'])]


# UNITS AND TESTS
def list_files(file_list):
    files = []
    with open(file_list) as handle:
        for line in handle:
            word = line.split('//', 1)[0].strip()
            if not word:
                continue
            if word.startswith('-f '):
                files += list_files(word[3:].strip())
            elif not word.startswith(('-', '+')):
                files.append(word)
    return files


def unit_of(path):
    units = []
    if os.path.isdir('dv/unit'):
        for unit in sorted(os.listdir('dv/unit')):
            file_list = os.path.join('dv/unit', unit, 'files.f')
            if os.path.isfile(file_list) and path in list_files(file_list):
                units.append(unit)
    stem = os.path.splitext(os.path.basename(path))[0]
    stem = stem[3:] if stem.startswith('hs_') else stem
    if stem in units:
        return stem, True
    if units:
        return units[0], True
    return stem, False


def first_top_test():
    try:
        with open('dv/top/tests.txt') as handle:
            for line in handle:
                words = line.split()
                if words and not words[0].startswith('#'):
                    return words[0]
    except FileNotFoundError:
        pass
    return None


# SEEDED DRAWS
def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    result = subprocess.run(['bash', '-c', 'shuf -n "$1" --random-source=<(yes "$2")', 'shuf', str(count), seed],
                            input='\n'.join(items) + '\n', capture_output=True, text=True, check=True)
    return result.stdout.split('\n')[:-1]


def read_table():
    rows = []
    if os.path.isfile(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                fields = line.rstrip('\n').split('\t')
                if line.startswith('#') or fields[0] == 'id' or not line.strip():
                    continue
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description='Add one-line RTL faults to mutants/table.tsv.')
    parser.add_argument('--count', type=int, default=30, help='rows to add, half in control logic')
    parser.add_argument('--seed', default='hengshan', help='text fed to shuf as its random source')
    parser.add_argument('--dry-run', action='store_true', help='print the new rows only')
    args = parser.parse_args()

    operators = load_operators()
    rows = read_table()
    taken = {(row['file'], row['line']) for row in rows}
    pools = {'control': [], 'other': []}
    by_key = {}
    for path in list_files(FILE_LIST):
        if not os.path.isfile(path):
            sys.exit(f'draw.py: {path} of {FILE_LIST} not found')
        for candidate in scan_file(path, operators):
            key = f"{candidate['file']}:{candidate['line']}"
            if (candidate['file'], str(candidate['line'])) not in taken:
                pools[candidate['class']].append(key)
                by_key[key] = candidate

    wanted = {'control': args.count // 2, 'other': args.count - args.count // 2}
    drawn = []
    for name in ('control', 'other'):
        picked = shuf(pools[name], wanted[name], f'{args.seed}:{name}')
        if len(picked) < wanted[name]:
            print(f'draw.py: only {len(picked)} {name} lines available of {wanted[name]}', file=sys.stderr)
        drawn += picked

    next_id = max([int(row['id']) for row in rows] + [0]) + 1
    top_test = first_top_test()
    added = []
    for key in drawn:
        candidate = by_key[key]
        names = [name for name, _ in candidate['applicable']]
        operator = shuf(names, 1, f'{args.seed}:{key}')[0]
        new = dict(candidate['applicable'])[operator]
        unit, has_bench = unit_of(candidate['file'])
        if has_bench:
            test = f'{unit}:{UNIT_SEED}'
        elif top_test:
            test = f'top:{top_test}'
        else:
            test = 'top:none'
            print(f'draw.py: no testbench covers {candidate["file"]} and dv/top/tests.txt lists no test',
                  file=sys.stderr)
        added.append({'id': str(next_id), 'unit': unit, 'file': candidate['file'],
                      'line': str(candidate['line']), 'class': candidate['class'], 'operator': operator,
                      'old': candidate['old'], 'new': new, 'test': test})
        next_id += 1

    lines = ['\t'.join(row[column] for column in COLUMNS) for row in added]
    if args.dry_run:
        print('\n'.join(lines))
        return
    new_table = not os.path.isfile(TABLE)
    with open(TABLE, 'a') as handle:
        if new_table:
            handle.write(HEADER + '\n' + '\t'.join(COLUMNS) + '\n')
        for line in lines:
            handle.write(line + '\n')
    print(f'draw.py: added {len(added)} rows to {TABLE}')


if __name__ == '__main__':
    main()
