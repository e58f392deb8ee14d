#!/usr/bin/env bash
# Usage: flops.sh OUT [NAME=VALUE...]
# Counts the flops of atr_top by unit and by register. Arrays are mapped to flops as the flow
# maps those under its macro limit, and unused or constant bits are removed, so the counts
# hold for sizes where no macro is placed. A flop is named by the register it drives.
set -euo pipefail

out=$1
shift
params=""
for p in "$@"; do
  params+=" -G $p"
done

mkdir -p "$(dirname "$out")"
TMPDIR=/tmp yosys -q -l "$out.log" -p "read_slang -D SYNTHESIS -f rtl/atr_min.f --top atr_top$params
hierarchy -check -top atr_top
proc
flatten
opt -full
memory_collect
memory_map
opt -full
opt_clean -purge
write_rtlil $out.il" > /dev/null

python3 - "$out.il" > "$out.txt" << 'PY'
import collections
import re
import sys

# Registers that drive a unit's output port carry the name of the top-level net.
top_nets = {'profile': 'u_csr', 'config_value': 'u_csr', 's_axil': 'u_csr', 'irq': 'u_csr',
            'ctx_init_done': 'u_ctx', 'db_init_done': 'u_db', 'sched_init_done': 'u_sched',
            'cpl_ready': 'u_csr'}

cells = []
cell = None
for line in open(sys.argv[1]):
    match = re.match(r'\s*cell \$(\S+) ', line)
    if match:
        cell = {'type': match.group(1), 'width': 0, 'q': ''}
        cells.append(cell)
    elif cell is not None:
        match = re.match(r'\s*parameter \\WIDTH (\d+)', line)
        if match:
            cell['width'] = int(match.group(1))
        match = re.match(r'\s*connect \\Q (.*)', line)
        if match:
            cell['q'] = match.group(1)
        if re.match(r'\s*end$', line):
            cell = None

units = collections.Counter()
registers = collections.defaultdict(collections.Counter)
for cell in cells:
    if 'dff' not in cell['type']:
        continue
    names = re.findall(r'([\\$]\S+)', cell['q'].replace('{', ' ').replace('}', ' '))
    name = names[0].lstrip('\\') if names else '?'
    name = re.sub(r'\[\d+\]', '[*]', name)
    name = re.sub(r'^\$(memory|driver)\\?\$?', '', name)
    name = re.sub(r'\$.*$', '', name)
    if name.startswith('gen_path_tables'):
        unit = 'gen_path_tables'
    elif '.' in name:
        unit = name.split('.')[0]
    else:
        unit = next((u for n, u in top_nets.items() if name.startswith(n)), 'top')
    units[unit] += cell['width']
    registers[unit][name] += cell['width']

print(f'total {sum(units.values())}')
for unit, count in units.most_common():
    print(f'unit {unit} {count}')
for unit, _ in units.most_common():
    for name, count in registers[unit].most_common(12):
        print(f'register {unit} {name} {count}')
PY
cat "$out.txt"
