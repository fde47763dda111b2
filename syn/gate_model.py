#!/usr/bin/env python3

import argparse
import gzip
import itertools
import re
import sys

# LIBERTY READER
BRACE = re.compile(r'[{}]')
TOKEN = re.compile(r'\s+|/\*.*?\*/|\\\n|"(?:[^"\\]|\\.|\\\n)*"|[{}():;,]|[^\s{}():;,"]+', re.S)


def tokens(text):
    for match in TOKEN.finditer(text):
        token = match.group(0)
        if token.isspace() or token.startswith('/*') or token == '\\\n':
            continue
        if token.startswith('"'):
            token = token[1:-1].replace('\\\n', ' ')
        yield token


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []

    def find(self, kind):
        return [group for group in self.groups if group.kind == kind]


def parse(stream):
    """Reads one group body after its opening brace, up to and including the closing brace."""
    root = Group('root', [])
    stack = [root]
    pending = []
    for token in stream:
        if token == '}':
            stack.pop()
            pending = []
        elif token == ';':
            if len(pending) >= 3 and pending[1] == ':':
                stack[-1].attrs[pending[0]] = ' '.join(pending[2:])
            pending = []
        elif token == '{':
            name = pending[0]
            args = [a for a in pending[2:-1] if a != ','] if len(pending) > 1 and pending[1] == '(' else []
            group = Group(name, args)
            stack[-1].groups.append(group)
            stack.append(group)
            pending = []
        else:
            pending.append(token)
    return root


def read_cells(path, wanted):
    opener = gzip.open if path.endswith('.gz') else open
    with opener(path, 'rt') as handle:
        text = handle.read()
    cells = {}
    for match in re.finditer(r'\bcell\s*\(\s*"?([A-Za-z0-9_]+)"?\s*\)\s*\{', text):
        name = match.group(1)
        if name not in wanted:
            continue
        depth = 1
        for brace in BRACE.finditer(text, match.end()):
            depth += 1 if brace.group(0) == '{' else -1
            if not depth:
                break
        body = parse(tokens(text[match.end():brace.end()]))
        cells[name] = body
    return cells


# BOOLEAN FUNCTIONS
# Liberty precedence, highest first: ' and !, then ^, then & * and juxtaposition, then | and +.
FUNCTION_TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!'^&*|+()])\s*")


class Function:
    def __init__(self, text, names):
        self.text = text
        self.names = names
        self.items = []
        position = 0
        while position < len(text):
            match = FUNCTION_TOKEN.match(text, position)
            if not match:
                raise ValueError(f'cannot read function "{text}"')
            self.items.append(match.group(1))
            position = match.end()
        self.position = 0
        self.tree = self.or_term()
        if self.peek() is not None:
            raise ValueError(f'trailing "{self.peek()}" in function "{text}"')

    def peek(self):
        return self.items[self.position] if self.position < len(self.items) else None

    def take(self):
        item = self.peek()
        self.position += 1
        return item

    def or_term(self):
        terms = [self.and_term()]
        while self.peek() in ('|', '+'):
            self.take()
            terms.append(self.and_term())
        return terms[0] if len(terms) == 1 else ('|', terms)

    def and_term(self):
        terms = [self.xor_term()]
        while True:
            item = self.peek()
            if item in ('&', '*'):
                self.take()
            elif item is None or item in ('|', '+', ')', '^', "'"):
                break
            terms.append(self.xor_term())
        return terms[0] if len(terms) == 1 else ('&', terms)

    def xor_term(self):
        terms = [self.unary()]
        while self.peek() == '^':
            self.take()
            terms.append(self.unary())
        return terms[0] if len(terms) == 1 else ('^', terms)

    def unary(self):
        if self.peek() == '!':
            self.take()
            return ('~', self.unary())
        result = self.primary()
        while self.peek() == "'":
            self.take()
            result = ('~', result)
        return result

    def primary(self):
        item = self.take()
        if item == '(':
            result = self.or_term()
            if self.take() != ')':
                raise ValueError(f'unbalanced function "{self.text}"')
            return result
        if item in ('0', '1'):
            return ('const', int(item))
        if item is None or item not in self.names:
            raise ValueError(f'unknown name "{item}" in function "{self.text}"')
        return ('name', item)

    def verilog(self, mapping, node=None):
        kind, body = node or self.tree
        if kind == 'name':
            return mapping.get(body, body)
        if kind == 'const':
            return f"1'b{body}"
        if kind == '~':
            return '~' + self.verilog(mapping, body)
        return '(' + f' {kind} '.join(self.verilog(mapping, term) for term in body) + ')'

    def value(self, values, node=None):
        """0 or 1 where the known pin values decide the function, else None."""
        kind, body = node or self.tree
        if kind == 'name':
            return values.get(body)
        if kind == 'const':
            return body
        if kind == '~':
            inner = self.value(values, body)
            return None if inner is None else 1 - inner
        terms = [self.value(values, term) for term in body]
        if kind == '&':
            return 0 if 0 in terms else (1 if None not in terms else None)
        if kind == '|':
            return 1 if 1 in terms else (0 if None not in terms else None)
        return None if None in terms else sum(terms) % 2

    def uses(self, name, node=None):
        kind, body = node or self.tree
        if kind == 'name':
            return body == name
        if kind == 'const':
            return False
        if kind == '~':
            return self.uses(name, body)
        return any(self.uses(name, term) for term in body)


# CELL MODELS
SIMPLE_NET = re.compile(r'^(?:[A-Za-z_][A-Za-z0-9_$]*|\\\S+ )(?:\s*\[\d+\])?$')


class CellModel:
    def __init__(self, name, cell):
        if cell.find('bus') or cell.find('bundle'):
            raise ValueError(f'{name}: bus pins are not modelled')
        pins = cell.find('pin')
        self.name = name
        self.inputs = [pin.args[0] for pin in pins if pin.attrs.get('direction') == 'input']
        storage = cell.find('ff') + cell.find('latch') + [self.table_latch(table) for table in cell.find('statetable')]
        if len(storage) > 1:
            raise ValueError(f'{name}: more than one storage group')
        self.storage = storage[0] if storage else None
        self.state = self.storage.args if self.storage else []
        names = set(self.inputs) | set(self.state)
        self.outputs = {}
        for pin in pins:
            if pin.attrs.get('direction') == 'output':
                function = pin.attrs.get('function', pin.attrs.get('state_function'))
                if function is None:
                    raise ValueError(f'{name}: output {pin.args[0]} has no function')
                self.outputs[pin.args[0]] = Function(function, names)
        self.control = {}
        if self.storage is not None:
            group = self.storage
            keys = ['clocked_on', 'next_state'] if group.kind == 'ff' else ['enable', 'data_in']
            for key in keys + ['clear', 'preset']:
                if key in group.attrs:
                    self.control[key] = Function(group.attrs[key], names)
            for key in keys:
                if key not in self.control:
                    raise ValueError(f'{name}: {group.kind} has no {key}')
        self.used_state = [var for var in self.state if any(f.uses(var) for f in self.outputs.values())]

    def table_latch(self, table):
        """A state table whose next state never reads the present one, taken as a latch."""
        inputs = table.args[0].split()
        state = table.args[1].split()
        if len(state) != 1 or not set(inputs) <= set(self.inputs):
            raise ValueError(f'{self.name}: state table on {table.args} is not modelled')
        rows = []
        for row in table.attrs.get('table', '').split(','):
            fields = [field.split() for field in row.split(':')]
            if len(fields) != 3 or len(fields[0]) != len(inputs) or fields[1] != ['-'] or len(fields[2]) != 1:
                raise ValueError(f'{self.name}: state table row "{row.strip()}" is not modelled')
            rows.append((fields[0], fields[2][0]))
        enable, data = [], []
        for values in itertools.product('LH', repeat=len(inputs)):
            matches = {after for before, after in rows
                       if all(want in ('-', have) for want, have in zip(before, values))}
            if len(matches) != 1 or not matches <= {'L', 'H', 'N'}:
                raise ValueError(f'{self.name}: state table gives {sorted(matches)} for {" ".join(values)}')
            term = ' * '.join(pin if value == 'H' else '!' + pin for pin, value in zip(inputs, values))
            after = matches.pop()
            if after != 'N':
                enable.append(f'({term})')
            if after == 'H':
                data.append(f'({term})')
        group = Group('latch', [state[0], state[0] + '_other'])
        group.attrs['enable'] = ' + '.join(enable) or '0'
        group.attrs['data_in'] = ' + '.join(data) or '0'
        return group

    def constant_outputs(self):
        """Outputs that hold a fixed value, as on a tie cell."""
        if self.storage is not None:
            return {}
        result = {}
        for pin, function in self.outputs.items():
            value = function.value({})
            if value is not None:
                result[pin] = value
        return result

    def lines(self, connect, prefix, constants):
        """Model lines for one instance. connect maps pins to nets, constants pins to tied values."""
        lines = []
        mapping = dict(connect)
        for pin, value in constants.items():
            mapping[pin] = f"1'b{value}"
        for var in self.used_state:
            mapping[var] = prefix + var
            lines.append(f'  reg {prefix}{var};')
        if self.storage is not None:
            lines += self.storage_lines(mapping, prefix, constants)
        for pin, function in self.outputs.items():
            if connect.get(pin):
                lines.append(f'  assign {connect[pin]} = {function.verilog(mapping)};')
        return lines

    def event(self, key, mapping, prefix, lines):
        """Edge for one control of a storage element, on the net itself where it is a plain pin."""
        function = self.control[key]
        kind, body = function.tree
        low = kind == '~'
        if low:
            kind, body = body
        if kind == 'name' and body in self.inputs and SIMPLE_NET.match(mapping[body]):
            return ('negedge ' if low else 'posedge ') + mapping[body]
        lines.append(f'  wire {prefix}{key} = {function.verilog(mapping)};')
        return f'posedge {prefix}{key}'

    def storage_lines(self, mapping, prefix, constants):
        # A control tied inactive is left out. Both controls live would need the other one's state
        # applied as each is released, which edge events do not give, so such a use is refused.
        group = self.storage
        controls = [key for key in ('clear', 'preset')
                    if key in self.control and self.control[key].value(constants) != 0]
        if len(controls) > 1:
            raise ValueError(f'{self.name}: clear and preset both driven, which the model does not take')
        values = {'clear': (0, 1), 'preset': (1, 0)}
        lines = []
        if group.kind == 'ff':
            events = [self.event('clocked_on', mapping, prefix, lines)]
            events += [self.event(key, mapping, prefix, lines) for key in controls]
            lines.append(f'  always @({" or ".join(events)})')
            data = self.control['next_state'].verilog(mapping)
            final = None
            assign = '<='
        else:
            lines.append('  always @*')
            data = self.control['data_in'].verilog(mapping)
            final = self.control['enable'].verilog(mapping)
            assign = '='

        branches = [(self.control[key].verilog(mapping), tuple(f"1'b{v}" for v in values[key])) for key in controls]
        branches.append((final, (data, f'~{data}')))
        for index, (test, pair) in enumerate(branches):
            keyword = 'if' if index == 0 else 'else if'
            if test is None:
                keyword = 'else' if index else ''
            head = f'{keyword} ({test}) ' if test is not None else (keyword + ' ' if keyword else '')
            body = ' '.join(f'{prefix}{var} {assign} {pair[self.state.index(var)]};' for var in self.used_state)
            lines.append(f'    {head}begin {body} end')
        return lines


# NETLIST
INSTANCE = re.compile(r'^  ((?:[A-Za-z_][A-Za-z0-9_$]*|\\\S+) +(?:[A-Za-z_][A-Za-z0-9_$]*|\\\S+) *)\(\n(.*?)\n  \);\n',
                      re.M | re.S)
CONNECTION = re.compile(r'^ *\.([A-Za-z0-9_]+)\((.*)\),?$')
LITERAL = re.compile(r"^1'[hb]([01])$")
CELL_NAME = re.compile(r'[A-Za-z0-9_]+_ASAP7_75t_[RLS]+')


def instances(text, models):
    for match in INSTANCE.finditer(text):
        cell = match.group(1).split()[0]
        if cell not in models:
            continue
        connect = {}
        for line in match.group(2).split('\n'):
            pin = CONNECTION.match(line)
            if not pin:
                raise ValueError(f'cannot read connection "{line.strip()}" of a {cell}')
            net = pin.group(2).strip()
            if net.startswith('\\') and not net.endswith(']'):
                net += ' '
            connect[pin.group(1)] = net
        missing = [pin for pin in models[cell].inputs if not connect.get(pin)]
        if missing:
            raise ValueError(f'a {cell} has no connection on {" ".join(missing)}')
        yield match, cell, connect


def tied_pins(model, connect, constant_nets):
    tied = {}
    for pin in model.inputs:
        literal = LITERAL.match(connect[pin].strip())
        if literal:
            tied[pin] = int(literal.group(1))
        elif connect[pin].strip() in constant_nets:
            tied[pin] = constant_nets[connect[pin].strip()]
    return tied


def expand(text, models, variants):
    """Netlist text with each standard cell instance replaced by its model lines."""
    constant_nets = {}
    for match, cell, connect in instances(text, models):
        for pin, value in models[cell].constant_outputs().items():
            if connect.get(pin):
                constant_nets[connect[pin].strip()] = value

    output = []
    position = 0
    for number, (match, cell, connect) in enumerate(instances(text, models)):
        model = models[cell]
        tied = tied_pins(model, connect, constant_nets) if model.storage is not None else {}
        key = (cell, tuple(sorted(tied.items())))
        variants[key] = variants.get(key, 0) + 1
        output.append(text[position:match.start()])
        output.append('\n'.join(model.lines(connect, f'gate_{number}_', tied)) + '\n')
        position = match.end()
    output.append(text[position:])
    return ''.join(output)


# CELL CHECK
# Each cell, with the pins the netlist ties held at their values, is set against the platform's own
# cell model in a four-valued simulator. Combinational cells see every input value, and storage
# cells a random walk of single input changes, so no clock and data edge fall together.
def check_bench(models, variants):
    lines = []
    bench = ['module hbc_gate_cells_tb;', '  integer errors = 0, compared = 0, step, pick;', '']
    tests = []
    for index, ((cell, tied), count) in enumerate(sorted(variants.items())):
        model = models[cell]
        tied = dict(tied)
        free = [pin for pin in model.inputs if pin not in tied]
        ports = list(model.outputs) + free
        lines.append(f'module model_{index} ({", ".join(ports)});')
        lines += [f'  input {pin};' for pin in free] + [f'  output {pin};' for pin in model.outputs]
        lines += model.lines({pin: pin for pin in ports}, '', tied) + ['endmodule', '']

        bench.append(f'  // {cell}' + (' with ' + ' '.join(f'{p}={v}' for p, v in tied.items()) if tied else ''))
        bench.append(f'  reg [{max(len(free), 1) - 1}:0] in_{index};')
        for pin in model.outputs:
            bench.append(f'  wire ref_{index}_{pin}, model_{index}_{pin};')
        pins = [f'.{pin}(in_{index}[{free.index(pin)}])' if pin in free else f".{pin}(1'b{tied[pin]})"
                for pin in model.inputs]
        bench.append(f'  {cell} ref_{index} ({", ".join(pins + [f".{p}(ref_{index}_{p})" for p in model.outputs])});')
        pins = [f'.{pin}(in_{index}[{free.index(pin)}])' for pin in free]
        bench.append(f'  model_{index} model_{index}_0 '
                     f'({", ".join(pins + [f".{p}(model_{index}_{p})" for p in model.outputs])});')
        known = {p: '1' if model.storage is None else f"ref_{index}_{p} !== 1'bx" for p in model.outputs}
        compare = ' '.join(
            f'if ({known[p]}) begin compared = compared + 1; '
            f'if (ref_{index}_{p} !== model_{index}_{p}) begin errors = errors + 1; '
            f'$display("mismatch {cell} {p} inputs %b: %b against %b", in_{index}, ref_{index}_{p}, '
            f'model_{index}_{p}); end end'
            for p in model.outputs)
        if model.storage is None:
            tests.append(f'    for (step = 0; step < {1 << len(free)}; step = step + 1) begin '
                         f'in_{index} = step; #1; {compare} end')
        else:
            tests.append(f'    in_{index} = $random;')
            tests.append(f'    for (step = 0; step < 4000; step = step + 1) begin '
                         f'pick = {{$random}} % {len(free)}; in_{index}[pick] = ~in_{index}[pick]; #1; '
                         f'{compare} end')
    bench += ['', '  initial begin'] + tests + [
        '    if (errors == 0 && compared > 0) $display("PASS gate.cell_models compared=%0d", compared);',
        '    else $display("FAIL gate.cell_models errors=%0d compared=%0d", errors, compared);',
        '    $finish;', '  end', '', 'endmodule']
    return '\n'.join(lines + bench) + '\n'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--liberty', action='append', required=True)
    parser.add_argument('--output', required=True)
    parser.add_argument('--check', help='also write a bench of the cell models against the platform models')
    options = parser.parse_args()

    with open(options.netlist) as handle:
        text = handle.read()
    used = set()
    for match in INSTANCE.finditer(text):
        cell = match.group(1).split()[0]
        if CELL_NAME.fullmatch(cell):
            used.add(cell)
    if not used:
        sys.exit('gate_model: no standard cell in the netlist')

    cells = {}
    for path in options.liberty:
        cells.update(read_cells(path, used))
    missing = sorted(used - set(cells))
    if missing:
        sys.exit('gate_model: not in the Liberty files: ' + ' '.join(missing))

    variants = {}
    try:
        models = {name: CellModel(name, cells[name]) for name in sorted(used)}
        expanded = expand(text, models, variants)
    except ValueError as error:
        sys.exit(f'gate_model: {error}')
    left = [line for line in expanded.split('\n') if re.match(r'^  [A-Za-z0-9_]+_ASAP7_75t_[RLS]+ ', line)]
    if left:
        sys.exit(f'gate_model: {len(left)} cell instances not replaced, first "{left[0].strip()}"')
    with open(options.output, 'w') as handle:
        handle.write(expanded)
    if options.check:
        with open(options.check, 'w') as handle:
            handle.write(check_bench(models, variants))
    print(f'gate_model: {sum(variants.values())} instances of {len(models)} cells replaced in {options.output}')


if __name__ == '__main__':
    main()
