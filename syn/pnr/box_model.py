#!/usr/bin/env python3
import argparse
import json
import sys


def bus_lines(name, direction, width, clock, capacitance):
    arc = ('      timing () {',
           f'        related_pin : "{clock}";')
    if direction == 'input':
        arc += ('        timing_type : setup_rising;',
                '        rise_constraint (scalar) { values ("0"); }',
                '        fall_constraint (scalar) { values ("0"); }',
                '      }')
        pin = ('      direction : input;', f'      capacitance : {capacitance};')
    else:
        arc += ('        timing_type : rising_edge;',
                '        cell_rise (scalar) { values ("0"); }',
                '        cell_fall (scalar) { values ("0"); }',
                '        rise_transition (scalar) { values ("0"); }',
                '        fall_transition (scalar) { values ("0"); }',
                '      }')
        pin = ('      direction : output;',)
    if width == 1:
        return [f'    pin ({name}) {{', *pin, *arc, '    }']
    return [f'    bus ({name}) {{', f'      bus_type : {name}_bus;', *pin, *arc, '    }']


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--ports', required=True, help='ports as JSON, in the layout of Yosys')
    parser.add_argument('--module', required=True)
    parser.add_argument('--clock', required=True)
    parser.add_argument('--capacitance', type=float, required=True, help='input pin load in fF')
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    with open(args.ports) as handle:
        modules = json.load(handle)['modules']
    if args.module not in modules:
        sys.exit(f'box_model: no module {args.module} in {args.ports}')
    ports = modules[args.module]['ports']
    if ports.get(args.clock, {}).get('direction') != 'input':
        sys.exit(f'box_model: {args.module} has no clock input {args.clock}')

    # LIBRARY HEAD
    lines = [f'library ({args.module}) {{',
             '  delay_model : table_lookup;',
             '  time_unit : "1ps";',
             '  voltage_unit : "1V";',
             '  current_unit : "1mA";',
             '  capacitive_load_unit (1, ff);',
             '  pulling_resistance_unit : "1kohm";',
             '  nom_voltage : 0.7;',
             '  nom_temperature : 100;',
             '  nom_process : 1;']
    for name, port in ports.items():
        width = len(port['bits'])
        if width > 1:
            lines += [f'  type ({name}_bus) {{',
                      '    base_type : array;',
                      '    data_type : bit;',
                      f'    bit_width : {width};',
                      f'    bit_from : {width - 1};',
                      '    bit_to : 0;',
                      '    downto : true;',
                      '  }']

    # PINS
    lines += [f'  cell ({args.module}) {{', '    area : 1;']
    for name, port in ports.items():
        if port['direction'] not in ('input', 'output'):
            sys.exit(f'box_model: port {name} is {port["direction"]}')
        if name == args.clock:
            lines += [f'    pin ({name}) {{', '      direction : input;', '      clock : true;',
                      f'      capacitance : {args.capacitance};', '    }']
            continue
        lines += bus_lines(name, port['direction'], len(port['bits']), args.clock, args.capacitance)
    lines += ['  }', '}']

    with open(args.out, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()
