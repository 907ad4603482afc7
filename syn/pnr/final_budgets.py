#!/usr/bin/env python3
import argparse
import json
import math
import re
import sys

try:
    import tkinter
except ImportError:
    sys.exit('final_budgets: Python has no Tcl interpreter (tkinter), so the constraint file cannot be read')


def constraint_delays(sdc, design, inputs, outputs, clocks):
    """Maximum port delays that the constraint file sets for the design, by port group."""
    tcl = tkinter.Tcl()
    calls = []
    ports = list(inputs) + list(outputs)

    # STUBS OF THE SDC COMMANDS
    def record(kind):
        def command(*words):
            calls.append((kind, list(words)))
            return ''
        return command

    def get_ports(*words):
        patterns = [word for word in words if not word.startswith('-')]
        return tcl.call('list', *[f'port:{pattern}' for pattern in patterns])

    def all_inputs(*words):
        return tcl.call('list', *[f'port:{name}' for name in ['clk', 'reset'] + list(inputs)
                                  if not ('-no_clocks' in words and name in clocks)])

    def all_outputs(*words):
        return tcl.call('list', *[f'port:{name}' for name in outputs])

    def name_of(*words):
        return re.sub(r'^port:', '', words[-1])

    tcl.createcommand('create_clock', record('clock'))
    tcl.createcommand('set_input_delay', record('input'))
    tcl.createcommand('set_output_delay', record('output'))
    tcl.createcommand('get_ports', get_ports)
    tcl.createcommand('all_inputs', all_inputs)
    tcl.createcommand('all_outputs', all_outputs)
    tcl.createcommand('current_design', lambda *words: design)
    tcl.createcommand('get_name', name_of)
    tcl.createcommand('get_full_name', name_of)
    tcl.eval(f'source {{{sdc}}}')

    # DELAYS BY GROUP
    delays = {}
    for kind, words in calls:
        if kind == 'clock' or '-max' not in words and '-min' in words:
            continue
        objects = []
        values = []
        index = 0
        while index < len(words):
            word = words[index]
            if word in ('-clock', '-reference_pin'):
                index += 2
                continue
            if word.startswith('-'):
                index += 1
                continue
            values.append(word)
            index += 1
        if len(values) != 2:
            raise SystemExit(f'final_budgets: cannot read set_{kind}_delay {" ".join(words)}')
        value = float(values[0])
        for item in tcl.splitlist(values[1]):
            pattern = re.sub(r'^port:', '', item)
            group = re.sub(r'\[\*\]$', '', pattern)
            if group in ports:
                delays[(kind, group)] = value
    return delays


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--sdc', required=True)
    parser.add_argument('--design', required=True)
    parser.add_argument('--ports', required=True, help='ports as JSON, in the layout of Yosys')
    parser.add_argument('--clock', default='clk')
    parser.add_argument('--period', type=float, required=True)
    parser.add_argument('--margin', type=float, required=True, help='share of the period added to outputs')
    parser.add_argument('--step', type=float, default=5.0)
    parser.add_argument('--times', required=True)
    parser.add_argument('--inputs', required=True)
    parser.add_argument('--outputs', required=True)
    args = parser.parse_args()

    with open(args.ports) as handle:
        module_ports = json.load(handle)['modules'][args.design]['ports']
    inputs = args.inputs.split()
    outputs = args.outputs.split()
    for group in inputs + outputs:
        if group not in module_ports:
            sys.exit(f'final_budgets: {args.design} has no port {group}')
    delays = constraint_delays(args.sdc, args.design, inputs, outputs, [args.clock])

    # TIMES FROM SYNTHESIS
    times = {}
    line_pattern = re.compile(r'^(input|output) (\S+) pins (\d+) timed (\d+) slack (-?[0-9.]+) at (\S+)$')
    with open(args.times) as handle:
        for line in handle:
            match = line_pattern.match(line.strip())
            if not match:
                sys.exit(f'final_budgets: unparsed line in {args.times}: {line.strip()}')
            direction, group, pins, timed, slack, pin = match.groups()
            times[(direction, group)] = (int(pins), int(timed), float(slack), pin)

    # CHECK
    failures = []
    margin = args.margin * args.period
    print(f'{"group":<15} {"kind":<6} {"pins":>5} {"timed":>5} {"slack":>8} {"time":>8} {"needed":>7} '
          f'{"sdc":>7}  worst pin')
    for direction, groups in (('input', inputs), ('output', outputs)):
        for group in groups:
            constraint = delays.get((direction, group))
            if (direction, group) not in times:
                failures.append(f'{direction} {group}: no timed pin in {args.times}')
                print(f'{group:<15} {direction:<6} {"-":>5} {"-":>5} {"-":>8} {"-":>8} {"-":>7} '
                      f'{constraint if constraint is not None else "-":>7}  missing')
                continue
            pins, timed, slack, pin = times[(direction, group)]
            # An input needs its latest arrival. An output needs what the period leaves after the
            # required time at its pin, plus the margin that synthesis keeps on register paths.
            time = args.period - slack
            needed = time if direction == 'input' else time + margin
            needed = args.step * math.ceil(needed / args.step - 1e-9)
            if constraint is None:
                failures.append(f'{direction} {group}: no maximum delay in {args.sdc}')
            elif constraint < needed:
                failures.append(f'{direction} {group}: {args.sdc} gives {constraint:g} ps, {needed:g} ps needed')
            print(f'{group:<15} {direction:<6} {pins:>5} {timed:>5} {slack:>8.1f} {time:>8.1f} {needed:>7g} '
                  f'{constraint if constraint is not None else "-":>7}  {pin}')

    for failure in failures:
        print(f'final_budgets: {failure}')
    if failures:
        sys.exit(1)
    print(f'final_budgets: every group of {args.design} is within {args.sdc}')


if __name__ == '__main__':
    main()
