#!/usr/bin/env python3
"""Register header check."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from plw_model import block, config  # noqa: E402
from plw_model.config import CellCfg, Command, Config, CoresetCfg, RntiCfg, SearchSpaceCfg, SsCellCfg  # noqa: E402

HEADER = ROOT / "sw" / "plw_regs.h"
SPEC = ROOT / "doc" / "interface.rst"
ALL = 0xFFFFFFFF

# Model state behind each field of the model's own layout
LAYOUT_STATE = {
    ("CFG_ERROR", "CODE"): ("cfg_error", (ALL, 0)),
    ("CFG_ERROR", "INDEX"): ("cfg_error", (0, ALL)),
    ("AXI_ERROR", "HALTED"): ("axi_halted", True),
    ("AXI_ERROR", "INDEX"): ("axi_index", ALL),
    ("CLK_CTRL", "FORCE_CLOCK"): ("force_clock", True),
    ("CLK_CTRL", "HOLDOFF"): ("holdoff", ALL),
}


def low_bit(mask):
    return (mask & -mask).bit_length() - 1


def field(expected, name, mask):
    """Expected _SHIFT and _MASK of a contiguous field."""
    if mask == 0 or (mask >> low_bit(mask)) & ((mask >> low_bit(mask)) + 1):
        raise AssertionError(f"{name}: model mask {mask:#x} is not one contiguous field")
    expected[f"{name}_SHIFT"] = low_bit(mask)
    expected[f"{name}_MASK"] = mask


# Model probes
def config_bits(change):
    """(address, mask) of the one register word that a change of a Config field touches, from
    the reset image."""
    cfg = Config.from_registers({})
    change(cfg)
    base = Config.from_registers({}).to_registers()
    touched = {a: v ^ base[a] for a, v in cfg.to_registers().items() if v != base[a]}
    if len(touched) != 1:
        raise AssertionError(f"a field change touched {len(touched)} registers")
    (address, mask), = touched.items()
    return address, mask


def command_bits(change):
    """Bits of CMD0 and CMD1 that a change of a Command field from all zeros touches."""
    cmd = Command.from_registers(0, 0)
    change(cmd)
    return cmd.to_registers()


def status_bits(address, **state):
    """Bits of a read-only register that model state set to all ones shows."""
    model = block.Block()
    for name, value in state.items():
        setattr(model, name, value)
    return model._read(address).data


def writable_bits(address):
    model = block.Block()
    model.apb_write(address, ALL)
    return model.apb_read(address).data


def abort_tag_bits():
    """Bits of CTRL that reach the tag of an abort."""
    model = block.Block()
    taken = []
    model.abort = lambda tag, completed, issued=None: taken.append(tag)
    mask = 0
    for bit in range(32):
        if 1 << bit & (block.CTRL_COMMIT | block.CTRL_FLUSH | block.CTRL_ABORT):
            continue
        taken.clear()
        model.apb_write(block.REG_CTRL, block.CTRL_ABORT | 1 << bit, abort_completed=0)
        if taken and taken[0]:
            mask |= 1 << bit
    return mask


def push_bits():
    mask = 0
    for bit in range(32):
        model = block.Block()
        model.apb_write(block.REG_CMD_PUSH, 1 << bit)
        if model.queue:
            mask |= 1 << bit
    return mask


def valid_config():
    cfg = Config(list_size=1)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=4, duration=2, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, class_mask=1, rnti_mask=1,
                                          num_candidates=[1, 0, 0, 0, 0])
    cfg.size_classes[0].payload_size = 40
    cfg.size_classes[0].rnti_mask = 1
    cfg.rntis[0] = RntiCfg(enable=True, value=0x1234)
    return cfg


def cross_carrier(cfg, classes=1, n_ci=1, cell=True):
    """Give set 0 a cross-carrier entry 1, with cell entry 1 configured unless cell is False."""
    if cell:
        cfg.cells[1] = CellCfg(configured=True, n_ci=n_ci)
    cfg.search_spaces[0].cells[1] = SsCellCfg(configured=True, class_mask=classes,
                                              num_candidates=[1, 0, 0, 0, 0])


def interleaved(cfg, groups, duration, bundle, size, shift=0):
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=groups, duration=duration,
                                 interleaved=True, bundle_size=bundle, interleaver_size=size,
                                 shift_index=shift)


# One configuration per check that fails only that check
CONFIG_ERRORS = {
    "LIST_SIZE": lambda c: setattr(c, "list_size", 3),
    "CORESET_EMPTY": lambda c: setattr(c.coresets[0], "num_groups", 0),
    "DURATION": lambda c: setattr(c.coresets[0], "duration", 0),
    "BUNDLE_SIZE": lambda c: setattr(c.coresets[0], "bundle_size", 2),
    "INTERLEAVER_SIZE": lambda c: interleaved(c, 4, 2, 2, 4),
    "INTERLEAVER_C": lambda c: interleaved(c, 1, 1, 6, 2),
    "SHIFT_INDEX": lambda c: interleaved(c, 4, 2, 6, 2, 275),
    "SET_CORESET": lambda c: setattr(c.search_spaces[0], "coreset", 2),
    "CANDIDATE_COUNT": lambda c: c.search_spaces[0].num_candidates.__setitem__(0, 9),
    "PAYLOAD_SIZE": lambda c: setattr(c.size_classes[0], "payload_size", 141),
    "CLASS_RNTI": lambda c: setattr(c.search_spaces[0], "rnti_mask", 2),
    "PS_RNTI": lambda c: (setattr(c.rntis[0], "ps_rnti", True),
                          c.rntis.__setitem__(1, RntiCfg(enable=True, ps_rnti=True, value=5))),
    "FIELD": lambda c: setattr(c.size_classes[0].fields[0], "width", 33),
    "WAKE_POSITION": lambda c: (setattr(c.search_spaces[0], "wake_up", True),
                                setattr(c.size_classes[0], "dormancy_bits", 6)),
    "CELL_NCI_ZERO": lambda c: c.cells.__setitem__(2, CellCfg(configured=True, n_ci=0)),
    "CELL_NCI_DUP": lambda c: (c.cells.__setitem__(1, CellCfg(configured=True, n_ci=5)),
                               c.cells.__setitem__(3, CellCfg(configured=True, n_ci=5))),
    "SET_CELL_COMMON": lambda c: (cross_carrier(c), setattr(c.search_spaces[0], "common", True)),
    "SET_CELL_UNCONFIGURED": lambda c: cross_carrier(c, cell=False),
    "CELL_CLASS": lambda c: (cross_carrier(c, classes=0b10), setattr(c.size_classes[1], "rnti_mask", 1)),
    "CIF_POSITION": lambda c: (setattr(c.size_classes[0], "cif_valid", True),
                               setattr(c.size_classes[0], "cif_position", 38)),
    "CORES": lambda c: setattr(c, "cores", 3),
    "SET_CELL_WAKE": lambda c: (cross_carrier(c), setattr(c.search_spaces[0], "wake_up", True)),
}

# Header names that the specification defines only by reference to another register: compared
# with the model where the header has them
OPTIONAL = {"PLW_SS_CELL_COUNTS_LEVEL_SHIFT", "PLW_SS_CELL_COUNTS_LEVEL_MASK"}


def model_map():
    """Every header name the model decides: {name: value} and {(name, args): value}."""
    expected = {"PLW_BLOCK_ID": block.BLOCK_ID}
    indexed = {}

    # Control and status addresses
    for name in dir(block):
        if name.startswith("REG_"):
            expected[f"PLW_{name[4:]}"] = getattr(block, name)
    for name in ("GLOBAL", "C_RNTI", "WAKE_CTRL"):
        expected[f"PLW_{name}"] = getattr(config, f"REG_{name}")
    for name in ("CORESETS", "SEARCH_SPACES", "SIZE_CLASSES", "CELLS", "FIELDS", "RNTIS", "LEVELS"):
        expected[f"PLW_NUM_{name}"] = getattr(config, f"NUM_{name}")

    # Configuration addresses, from where each entry's fields land
    for k in range(1, config.NUM_CELLS):
        indexed[("PLW_CELL", (k,))] = config_bits(lambda c: setattr(c.cells[k], "n_ci", 1))[0]
    for p in range(config.NUM_CORESETS):
        indexed[("PLW_CS_CFG", (p,))] = config_bits(
            lambda c: setattr(c.coresets[p], "num_groups", 1))[0]
        indexed[("PLW_CS_SHIFT", (p,))] = config_bits(
            lambda c: setattr(c.coresets[p], "shift_index", 1))[0]
        indexed[("PLW_CS_SCRAMBLING", (p,))] = config_bits(
            lambda c: setattr(c.coresets[p], "scrambling_id", 1))[0]
    for s in range(config.NUM_SEARCH_SPACES):
        indexed[("PLW_SS_CFG", (s,))] = config_bits(
            lambda c: setattr(c.search_spaces[s], "enable", True))[0]
        indexed[("PLW_SS_COUNTS", (s,))] = config_bits(
            lambda c: c.search_spaces[s].num_candidates.__setitem__(0, 1))[0]
        indexed[("PLW_SS_CLASSES", (s,))] = config_bits(
            lambda c: setattr(c.search_spaces[s], "class_mask", 1))[0]
        for k in range(1, config.NUM_CELLS):
            indexed[("PLW_SS_CELL_CFG", (s, k))] = config_bits(
                lambda c: setattr(c.search_spaces[s].cells[k], "configured", True))[0]
            indexed[("PLW_SS_CELL_COUNTS", (s, k))] = config_bits(
                lambda c: c.search_spaces[s].cells[k].num_candidates.__setitem__(0, 1))[0]
    for k in range(config.NUM_SIZE_CLASSES):
        indexed[("PLW_CLASS_CFG", (k,))] = config_bits(
            lambda c: setattr(c.size_classes[k], "payload_size", 1))[0]
        for f in range(config.NUM_FIELDS):
            indexed[("PLW_CLASS_FIELD", (k, f))] = config_bits(
                lambda c: setattr(c.size_classes[k].fields[f], "offset", 1))[0]
        indexed[("PLW_CLASS_CIF", (k,))] = config_bits(
            lambda c: setattr(c.size_classes[k], "cif_position", 1))[0]
    for r in range(config.NUM_RNTIS):
        indexed[("PLW_RNTI", (r,))] = config_bits(lambda c: setattr(c.rntis[r], "value", 1))[0]

    # Configuration fields, as Config.to_registers places them in entry 0
    def cfg_field(name, change, register):
        address, mask = config_bits(change)
        if address != register:
            raise AssertionError(f"{name}: model places the field at {address:#x}")
        field(expected, name, mask)

    fields = {
        "PLW_GLOBAL_NUMEROLOGY": ("numerology", ALL),
        "PLW_GLOBAL_LIST_SIZE": ("list_size", ALL),
        "PLW_GLOBAL_CELL_ID": ("cell_id", ALL),
        "PLW_GLOBAL_CORES": ("cores", ALL),
        "PLW_C_RNTI_VALUE": ("c_rnti", ALL),
    }
    for name, (attribute, value) in fields.items():
        cfg_field(name, lambda c: setattr(c, attribute, value),
                  config.REG_C_RNTI if "C_RNTI" in name else config.REG_GLOBAL)
    for attribute, value in (("enable", True), ("budget", ALL), ("default_wake", True)):
        cfg_field(f"PLW_WAKE_CTRL_{attribute.upper()}",
                  lambda c: setattr(c.wake, attribute, value), config.REG_WAKE_CTRL)
    cell = config.REG_CELL_BASE + config.CELL_STRIDE
    cfg_field("PLW_CELL_N_CI", lambda c: setattr(c.cells[1], "n_ci", ALL), cell)
    cfg_field("PLW_CELL_CONFIGURED", lambda c: setattr(c.cells[1], "configured", True), cell)
    coreset = config.REG_CORESET_BASE
    for attribute, value in (("num_groups", ALL), ("duration", ALL), ("interleaved", True),
                             ("bundle_size", ALL), ("interleaver_size", ALL), ("enable", True)):
        cfg_field(f"PLW_CS_CFG_{attribute.upper()}",
                  lambda c: setattr(c.coresets[0], attribute, value), coreset)
    cfg_field("PLW_CS_SHIFT_SHIFT_INDEX", lambda c: setattr(c.coresets[0], "shift_index", ALL),
              coreset + 4)
    cfg_field("PLW_CS_SCRAMBLING_ID", lambda c: setattr(c.coresets[0], "scrambling_id", ALL),
              coreset + 8)
    cfg_field("PLW_CS_SCRAMBLING_ID_VALID",
              lambda c: setattr(c.coresets[0], "scrambling_id_valid", True), coreset + 8)
    search_space = config.REG_SEARCH_SPACE_BASE
    for attribute, value in (("coreset", ALL), ("common", True), ("wake_up", True),
                             ("rnti_mask", ALL), ("enable", True)):
        cfg_field(f"PLW_SS_CFG_{attribute.upper()}",
                  lambda c: setattr(c.search_spaces[0], attribute, value), search_space)
    cfg_field("PLW_SS_CLASSES_CLASS_MASK", lambda c: setattr(c.search_spaces[0], "class_mask", ALL),
              search_space + 8)
    ss_cell = config.REG_SS_CELL_BASE + config.SS_CELL_STRIDE
    for attribute, value in (("class_mask", ALL), ("configured", True)):
        cfg_field(f"PLW_SS_CELL_CFG_{attribute.upper()}",
                  lambda c: setattr(c.search_spaces[0].cells[1], attribute, value), ss_cell)
    for j in range(config.NUM_LEVELS):
        address, mask = config_bits(lambda c: c.search_spaces[0].num_candidates.__setitem__(j, ALL))
        if address != search_space + 4:
            raise AssertionError(f"level {j} count placed at {address:#x}")
        indexed[("PLW_SS_COUNTS_LEVEL_SHIFT", (j,))] = low_bit(mask)
        indexed[("PLW_SS_COUNTS_LEVEL_MASK", (j,))] = mask

        # The entry counts share the layout of SS_COUNTS
        address, entry_mask = config_bits(
            lambda c: c.search_spaces[0].cells[1].num_candidates.__setitem__(j, ALL))
        if address != ss_cell + 4 or entry_mask != mask:
            raise AssertionError(f"level {j} entry count placed at {address:#x}, bits {entry_mask:#x}")
        indexed[("PLW_SS_CELL_COUNTS_LEVEL_SHIFT", (j,))] = low_bit(mask)
        indexed[("PLW_SS_CELL_COUNTS_LEVEL_MASK", (j,))] = mask
    size_class = config.REG_CLASS_BASE
    for attribute in ("payload_size", "rnti_mask", "wake_position", "dormancy_bits"):
        cfg_field(f"PLW_CLASS_CFG_{attribute.upper()}",
                  lambda c: setattr(c.size_classes[0], attribute, ALL), size_class)
    for attribute in ("offset", "width"):
        cfg_field(f"PLW_CLASS_FIELD_{attribute.upper()}",
                  lambda c: setattr(c.size_classes[0].fields[0], attribute, ALL), size_class + 4)
    for attribute, value in (("cif_position", ALL), ("cif_valid", True)):
        cfg_field(f"PLW_CLASS_CIF_{attribute.upper()}",
                  lambda c: setattr(c.size_classes[0], attribute, value), size_class + 20)
    for attribute, value in (("value", ALL), ("enable", True), ("ps_rnti", True)):
        cfg_field(f"PLW_RNTI_{attribute.upper()}", lambda c: setattr(c.rntis[0], attribute, value),
                  config.REG_RNTI_BASE)

    # Occasion command words
    for attribute, value in (("tag", ALL), ("slot", ALL), ("coreset", ALL),
                             ("wake_occasion", True), ("window_last", True),
                             ("window_tag", ALL), ("search_space_mask", ALL), ("cell_mask", ALL),
                             ("llr_base", ALL)):
        cmd0, cmd1 = command_bits(lambda c: setattr(c, attribute, value))
        if bool(cmd0) == bool(cmd1):
            raise AssertionError(f"command field {attribute} is not in exactly one word")
        field(expected, f"PLW_CMD{0 if cmd0 else 1}_{attribute.upper()}", cmd0 or cmd1)
    field(expected, "PLW_CMD_PUSH_PUSH", push_bits())

    # Control, status and interrupt fields
    for name in ("COMMIT", "FLUSH", "ABORT", "AXI_ERROR_CLEAR"):
        field(expected, f"PLW_CTRL_{name}", getattr(block, f"CTRL_{name}"))
    field(expected, "PLW_CTRL_ABORT_TAG", abort_tag_bits())
    status = block.REG_STATUS
    field(expected, "PLW_STATUS_COMMIT_PENDING", status_bits(status, pending=Config()))
    field(expected, "PLW_STATUS_FIRST_TAG_VALID", status_bits(status, first_tag_valid=True))
    field(expected, "PLW_STATUS_EPOCH", status_bits(status, epoch=ALL))
    field(expected, "PLW_STATUS_FIRST_TAG", status_bits(status, first_tag=ALL))
    for name in ("OCC_DONE", "LLR_RELEASE", "QUEUE_OVERFLOW", "CFG_ERROR", "AXI_ERROR",
                 "RING_FULL", "WAKE"):
        field(expected, f"PLW_INT_{name}", 1 << getattr(block, f"INT_{name}"))
    expected["PLW_INT_ALL_MASK"] = block.INT_MASK
    field(expected, "PLW_LLR_RELEASE_TAG", status_bits(block.REG_LLR_RELEASE, release_tag=ALL))
    field(expected, "PLW_LLR_RELEASE_COUNT",
          status_bits(block.REG_LLR_RELEASE, release_count=ALL))
    field(expected, "PLW_QUEUE_STATUS_LEVEL",
          status_bits(block.REG_QUEUE_STATUS, queue=[None] * 15))
    field(expected, "PLW_RING_BASE_ADDR", writable_bits(block.REG_RING_BASE))
    field(expected, "PLW_RING_SIZE_LOG2", writable_bits(block.REG_RING_SIZE))
    field(expected, "PLW_RING_RD_PTR", writable_bits(block.REG_RING_RD_PTR))
    field(expected, "PLW_RING_WR_PTR",
          status_bits(block.REG_RING_WR_PTR, ring_size=15, ring_records=0xFFFF,
                      ring_rd_ptr=0xFFFF))

    # Fields of the model's own layout
    for register, fields in block.REGISTER_FIELDS.items():
        for name, layout in fields.items():
            field(expected, f"PLW_{register}_{name}", layout.mask)

    # Configuration check codes, from one failing configuration each
    expected["PLW_CFG_ERR_NONE"] = block.check_config(valid_config())[0]
    expected["PLW_CFG_ERR_PENDING"] = block.CFG_PENDING
    for name, change in CONFIG_ERRORS.items():
        cfg = valid_config()
        change(cfg)
        expected[f"PLW_CFG_ERR_{name}"] = block.check_config(cfg)[0]
    return expected, indexed


def layout_failures():
    """Differences between the model's field layout and the model's own reads and writes."""
    failures = []
    laid_out = {(register, name) for register, fields in block.REGISTER_FIELDS.items()
                for name in fields}
    for register, name in sorted(set(LAYOUT_STATE) - laid_out):
        failures.append(f"{register}.{name} is not in the model's field layout")

    # Read each field with its state at all ones
    for register, fields in block.REGISTER_FIELDS.items():
        address = getattr(block, f"REG_{register}")
        for name, layout in fields.items():
            if (register, name) not in LAYOUT_STATE:
                failures.append(f"no model state named for {register}.{name}")
                continue
            attribute, value = LAYOUT_STATE[(register, name)]
            shown = status_bits(address, **{attribute: value})
            if shown != layout.mask:
                failures.append(f"model reads {register}.{name} as {shown:#010x}, its layout "
                                f"gives {layout.mask:#010x}")

    # Write each CLK_CTRL field alone
    clock_fields = block.REGISTER_FIELDS["CLK_CTRL"]
    union = sum(layout.mask for layout in clock_fields.values())
    if writable_bits(block.REG_CLK_CTRL) != union:
        failures.append(f"model writes CLK_CTRL bits {writable_bits(block.REG_CLK_CTRL):#010x}, "
                        f"its fields cover {union:#010x}")
    state = {name: LAYOUT_STATE.get(("CLK_CTRL", name), (None,))[0] for name in clock_fields}
    for name, layout in clock_fields.items():
        model = block.Block()
        model.apb_write(block.REG_CLK_CTRL, layout.mask)
        held = {other: int(getattr(model, str(attribute), -1))
                for other, attribute in state.items()}
        wanted = {other: (1 << layout.width) - 1 if other == name else 0 for other in clock_fields}
        if held != wanted:
            failures.append(f"a write of CLK_CTRL.{name} alone leaves {held}, not {wanted}")
    return failures


# Interface specification
def spec_registers():
    """{register name: (address text, [(field, high, low)])} from the register tables."""
    text = SPEC.read_text()
    section = text[text.index("\nRegisters\n"):]
    registers = {}
    rows = re.findall(r"^   \* - (0x[^\n]+)\n     - ``(\w+)``[^\n]*\n((?:     - [^\n]*\n|       [^\n]*\n)*)",
                      section, re.M)
    for address, name, rest in rows:
        cells = re.split(r"^     - ", rest, flags=re.M)
        fields_text = " ".join(cells[-1].split())
        fields = []
        for high, low, field_name in re.findall(r"(\d+)(?::(\d+))? ``(\w+)``", fields_text):
            fields.append((field_name, int(high), int(low or high)))
        registers[name] = (address.strip(), fields)
    return registers


def spec_map(registers):
    """Header names of the named fields in the specification, with their masks."""
    masks = {}
    for register, (_, fields) in registers.items():
        for name, high, low in fields:
            if register == "INT_STATUS":
                header = f"PLW_INT_{name}"
            elif register == "CS_SCRAMBLING":
                header = f"PLW_CS_{name}"
            else:
                header = f"PLW_{register}_{name}"
            masks[(register, name)] = (header, ((1 << (high - low + 1)) - 1) << low)
    return masks


def spec_check_codes():
    """{name: code} of the configuration checks table."""
    text = SPEC.read_text()
    table = text[text.index("Configuration checks"):]
    table = table[:table.index("\n\n", table.index("   * -"))]
    return {name: int(code) for code, name in
            re.findall(r"^   \* - (\d+)\n     - ``(\w+)``", table, re.M)}


# Header
def header_names(header):
    names = re.findall(r"^#define\s+(PLW_\w+)(\([^)]*\))?", header.read_text(), re.M)
    return {name: bool(args) for name, args in names if name != "PLW_REGS_H"}


def dump_header(header, expected, indexed, build):
    """Compile a program that prints every expected name from the header and run it."""
    lines = ["#include <stdio.h>", f'#include "{header.name}"', "", "int main(void)", "{"]
    for name in sorted(expected):
        lines += [f"#ifdef {name}",
                  f'  printf("{name} %lu\\n", (unsigned long)({name}));',
                  "#else", f'  printf("{name} missing\\n");', "#endif"]
    for name, args in sorted(indexed):
        call = f"{name}({', '.join(f'{a}u' for a in args)})"
        label = f"{name}({','.join(str(a) for a in args)})"
        lines += [f"#ifdef {name}",
                  f'  printf("{label} %lu\\n", (unsigned long)({call}));',
                  "#else", f'  printf("{label} missing\\n");', "#endif"]
    lines += ["  return 0;", "}", ""]
    build.mkdir(parents=True, exist_ok=True)
    source = build / "plw_regs_dump.c"
    binary = build / "plw_regs_dump"
    source.write_text("\n".join(lines))
    compiler = os.environ.get("CC", "cc")
    command = [compiler, "-std=c99", "-O1", "-Wall", "-Wextra", "-Werror", "-pedantic",
               "-I", str(header.parent), "-o", str(binary), str(source)]
    print(f"compiling {header.name}: {' '.join(command[:7])}")
    if subprocess.run(command).returncode != 0:
        raise SystemExit(f"FAIL {header.name} does not compile\n0 passed, 1 failed")
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        label, value = line.rsplit(" ", 1)
        values[label] = None if value == "missing" else int(value)
    return values


def main():
    parser = argparse.ArgumentParser(description="compare the register header with the model")
    parser.add_argument("--build", default="build/model", help="folder for the dump program")
    parser.add_argument("--header", default=str(HEADER), help="header to check")
    args = parser.parse_args()
    header = Path(args.header)
    failures = []

    expected, indexed = model_map()
    registers = spec_registers()
    if len(registers) < 30:
        failures.append(f"only {len(registers)} registers read from the specification")

    # Model layout against the model's reads and writes
    layout = layout_failures()
    failures += layout
    count = sum(len(fields) for fields in block.REGISTER_FIELDS.values())
    print(f"model layout: {count} fields of {len(block.REGISTER_FIELDS)} registers compared with "
          f"the model's reads and writes, {len(layout)} differences")

    # Model against the specification: every named field, and every address
    spec_fields = spec_map(registers)
    for (register, name), (field_name, mask) in sorted(spec_fields.items()):
        wanted = expected.get(f"{field_name}_MASK")
        if wanted is None:
            failures.append(f"specification field {register}.{name} ({field_name}) not in the map")
        elif wanted != mask:
            failures.append(f"{register}.{name}: specification {mask:#010x}, model {wanted:#010x}")
    for register, (address, _) in sorted(registers.items()):
        terms = re.fullmatch(r"(0x[0-9A-Fa-f]+)((?: \+ \d+[a-z])*)", address)
        if not terms:
            failures.append(f"{register}: cannot read address '{address}'")
            continue
        base = int(terms.group(1), 16)
        strides = [int(s) for s in re.findall(r"(\d+)[a-z]", terms.group(2))]
        address_name = f"PLW_{register}"
        if not strides:
            got = expected.get(address_name)
            if got != base:
                failures.append(f"{register}: specification address {base:#05x}, model {got}")
            continue

        # Evaluate the specification's address at every index the model has
        points = {indexes: value for (name, indexes), value in indexed.items() if name == address_name}
        if not points:
            failures.append(f"{register}: no indexed address in the model")
        for indexes, got in sorted(points.items()):
            if len(indexes) != len(strides):
                failures.append(f"{register}: model has {len(indexes)} indexes, specification {len(strides)}")
                continue
            wanted = base + sum(stride * index for stride, index in zip(strides, indexes))
            if got != wanted:
                failures.append(f"{register}{list(indexes)}: specification address {wanted:#05x}, "
                                f"model {got:#05x}")
    codes = spec_check_codes()
    if len(codes) != len(CONFIG_ERRORS):
        failures.append(f"{len(codes)} configuration checks read from the specification")
    for name, code in sorted(codes.items()):
        if expected.get(f"PLW_CFG_ERR_{name}") != code:
            failures.append(f"check {name}: specification code {code}, model "
                            f"{expected.get(f'PLW_CFG_ERR_{name}')}")
    print(f"specification: {len(registers)} registers, {len(spec_fields)} named fields and "
          f"{len(codes)} check codes compared")

    # Header against the model, name by name
    names = header_names(header)
    known = set(expected) | {name for name, _ in indexed}
    for name in sorted(set(names) - known):
        failures.append(f"header name {name} is not in the model's register map")
    values = dump_header(header, expected, indexed, Path(args.build))
    compared = 0
    for label, wanted in sorted(expected.items()) + sorted(
            (f"{n}({','.join(map(str, a))})", v) for (n, a), v in indexed.items()):
        got = values.get(label)
        if got is None and label.split("(")[0] in OPTIONAL:
            continue
        compared += 1
        if got is None:
            failures.append(f"{label} missing from the header")
        elif got != wanted:
            failures.append(f"{label} = {got:#x} in the header, {wanted:#x} in the model")
    print(f"header: {len(names)} names, {compared} values compared with the model")

    for failure in failures:
        print(f"FAIL {failure}")
    print(f"register header check: {len(failures)} differences")
    print(f"{int(not failures)} passed, {int(bool(failures))} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
