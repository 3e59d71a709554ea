#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

# Header field name and macro stem, by register and the register map's words for the field
FIELD_NAMES = {
    ("CTRL", "Q-channel policy"): ("POLICY_DENY", "CTRL_POLICY_DENY"),
    ("STATUS", "context busy"): ("CTX_BUSY", "STATUS_CTX_BUSY"),
    ("STATUS", "half sealed"): ("HALF_SEALED", "STATUS_HALF_SEALED"),
    ("STATUS", "decoder busy"): ("DEC_BUSY", "STATUS_DEC_BUSY"),
    ("STATUS", "status FIFO level"): ("FIFO_LEVEL", "STATUS_FIFO_LEVEL"),
    ("STATUS", "sequence of the last accepted start"): ("SEQ", "STATUS_SEQ"),
    ("SLOT_START", "with pstrb[0] set requests a slot start"): ("GO", "SLOT_START_GO"),
    ("STATUS_POP", "entry"): ("ENTRY", "SW_ENTRY"),
    ("STATUS_POP", "status"): ("STATUS", "SW_STATUS"),
    ("STATUS_POP", "RNTI index"): ("RNTI_IDX", "SW_RNTI_IDX"),
    ("STATUS_POP", "PBCH"): ("PBCH", "SW_PBCH"),
    ("STATUS_POP", "UCI"): ("UCI", "SW_UCI"),
    ("STATUS_POP", "slot sequence"): ("SEQ", "SW_SEQ"),
    ("STATUS_POP", "valid"): ("VALID", "SW_VALID"),
    ("NS_TABLE_ADDR_HI", "address"): ("ADDR", "NS_ADDR_HI"),
    ("NS_RESULT_ADDR_HI", "address"): ("ADDR", "NS_ADDR_HI"),
    ("NS_TABLE_COUNT", "number of entries"): ("COUNT", "NS_TABLE_COUNT"),
    ("NS_SLOT_CFG", "LLR half"): ("HALF", "NS_SLOT_CFG_HALF"),
    ("NS_SLOT_CFG", "early termination"): ("ET", "NS_SLOT_CFG_ET"),
    ("NS_SLOT_CFG", "escalation"): ("ESC", "NS_SLOT_CFG_ESC"),
    ("NS_BUDGET", "cycle budget from SLOT_START"): ("BUDGET", "NS_BUDGET"),
    ("NS_SS_LSIZE", "search space list size"): ("LSIZE", "NS_SS_LSIZE"),
    ("NS_ESC_THRESHOLD", "for jobs that start at L = 2"): ("L2", "NS_ESC_THRESHOLD"),
    ("NS_ESC_THRESHOLD", "for jobs that start at L = 4"): ("L4", "NS_ESC_THRESHOLD_L4"),
    ("NS_RNTI", "RNTI k"): ("VALUE", "NS_RNTI_VALUE"),
    ("NS_RNTI", "expected DCI count"): ("EXPECTED", "NS_RNTI_EXPECTED"),
    ("NS_CORESET_GEOM", "store base CCE"): ("STORE_BASE", "GEOM_STORE_BASE"),
    ("NS_CORESET_GEOM", "CCE count"): ("CCE_COUNT", "GEOM_CCE_COUNT"),
    ("NS_CORESET_GEOM", "duration"): ("DURATION", "GEOM_DURATION"),
    ("NS_CORESET_GEOM", "bundle size"): ("BUNDLE", "GEOM_BUNDLE"),
    ("NS_CORESET_GEOM", "interleaved"): ("INTERLEAVED", "GEOM_INTERLEAVED"),
    ("NS_CORESET_GEOM", "R"): ("R", "GEOM_R"),
    ("NS_CORESET_SHIFT", "shift index"): ("SHIFT", "CORESET_SHIFT"),
    ("NS_PBCH_JOB", "enable"): ("ENABLE", "PBCH_ENABLE"),
    ("NS_PBCH_JOB", "list size"): ("LSIZE", "PBCH_LSIZE"),
    ("NS_PBCH_JOB", "L_max class"): ("LMAX64", "PBCH_LMAX64"),
    ("NS_PBCH_JOB", "scrambling phase v"): ("PHASE", "PBCH_PHASE"),
    ("NS_PBCH_JOB", "first store CCE"): ("FIRST_CCE", "PBCH_FIRST_CCE"),
    ("NS_PBCH_JOB", "N_ID^cell"): ("CELL_ID", "PBCH_CELL_ID"),
    ("NS_PBCH_FLOOR", "smallest LLR magnitude sum of a PBCH job that is decoded"):
        ("FLOOR", "NS_PBCH_FLOOR"),
    ("NS_UCI_ADDR_HI", "address"): ("ADDR", "NS_ADDR_HI"),
    ("NS_UCI_COUNT", "number of UCI jobs"): ("COUNT", "NS_UCI_COUNT"),
}

ACCESS = ("RO", "RW", "WO", "W1C")
POSITION = re.compile(r"``\[(\d+)(?::(\d+))?\](?: = \d+)?``")
ADDRESS = re.compile(r"(?:\w+ )+address ``\[(\d+):(\d+)\]``(?: in ``\[(\d+):(\d+)\]``)?")
LSIZE = re.compile(r"per search space ``([a-z])`` in ``\[(\d+)\1\+(\d+):\2\1\]``")
LSIZE_CODES = re.compile(r"(\d+), (\d+), (\d+) for L = (\d+), (\d+), (\d+); (\d+) means (\d+)")


def fail(message):
    print(f"hdr_table: {message}", file=sys.stderr)
    sys.exit(1)


# HEADER
def header_macros(path):
    text = re.sub(r"/\*.*?\*/", " ", path.read_text(), flags=re.S)
    text = re.sub(r"//[^\n]*", "", text).replace("\\\n", " ")
    macros = {}
    guards = set()
    for line in text.splitlines():
        line = line.strip()
        guard = re.fullmatch(r"#\s*ifndef\s+(\w+)", line)
        define = re.fullmatch(r"#\s*define\s+(\w+)(?:\(([^)]*)\))?\s*(.*)", line)
        if not line or re.fullmatch(r"#\s*endif\b.*", line):
            continue
        if guard:
            guards.add(guard.group(1))
        elif define and define.group(1) in guards and not define.group(3):
            continue
        elif define:
            params = define.group(2)
            macros[define.group(1)] = 0 if params is None else len(params.split(","))
        else:
            fail(f"{path.name} holds a line that is not a #define: {line}")
    return macros


# SPECIFICATION TEXT
def sections(path):
    lines = path.read_text().splitlines()
    found = {}
    title, start = None, 0
    for number in range(1, len(lines)):
        above = lines[number - 1].rstrip()
        if above and re.fullmatch(r"([=\-~^])\1{3,}", lines[number]) and \
                len(lines[number]) >= len(above):
            if title is not None:
                found[title] = lines[start:number - 1]
            if above in found:
                fail(f"two sections are titled {above}")
            title, start = above, number + 1
    found[title] = lines[start:]
    return found


def section(spec, title):
    if title not in spec:
        fail(f"the specification has no section {title}")
    return spec[title]


def list_table(lines, header, where):
    found = []
    index = 0
    while index < len(lines):
        start = lines[index].strip() == ".. list-table::"
        index += 1
        rows = []
        while start and index < len(lines) and (not lines[index] or lines[index][0] == " "):
            line = lines[index].rstrip()
            index += 1
            row = re.fullmatch(r"   \* - ?(.*)", line)
            cell = re.fullmatch(r"     - ?(.*)", line)
            more = re.fullmatch(r"       (\S.*)", line)
            if not line or re.fullmatch(r"   :[\w-]+:.*", line):
                continue
            if row:
                rows.append([row.group(1)])
            elif cell and rows:
                rows[-1].append(cell.group(1))
            elif more and rows:
                rows[-1][-1] += " " + more.group(1)
            else:
                fail(f"{where}: table line not understood: {line.strip()}")
        if rows and rows[0] == header:
            for row in rows[1:]:
                if len(row) != len(header):
                    fail(f"{where}: row {row[:2]} has {len(row)} cells, not {len(header)}")
            found.append(rows[1:])
    if len(found) != 1:
        fail(f"{where}: {len(found)} tables with the columns {', '.join(header)}, expected one")
    return found[0]


def sentence(lines, pattern, where):
    matches = re.findall(pattern, " ".join(line.strip() for line in lines))
    if len(matches) != 1:
        fail(f"{where}: {len(matches)} sentences match '{pattern}', expected one")
    return matches[0]


def number(text, where):
    if not re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text):
        fail(f"{where}: '{text}' is not a number")
    return int(text, 0)


def bit_range(msb, lsb, where):
    msb, lsb = int(msb), int(lsb if lsb is not None else msb)
    if lsb > msb:
        fail(f"{where}: bits {msb}:{lsb} run upward")
    return lsb, msb - lsb + 1


def field_name(reg, phrase, where):
    if (reg, phrase) not in FIELD_NAMES:
        fail(f"{where}: field '{phrase}' has no header name in {Path(__file__).name}")
    return FIELD_NAMES[(reg, phrase)]


# Each position in a fields cell names the words after it, up to the next punctuation outside
# parentheses
def positions(text, where):
    found = []
    matches = list(POSITION.finditer(text))
    for number, match in enumerate(matches):
        end = matches[number + 1].start() if number + 1 < len(matches) else len(text)
        phrase = re.sub(r"\([^)]*\)", "", text[match.end():end])
        phrase = re.split(r"[,.;:]", phrase)[0].replace("``", "")
        phrase = re.sub(r"\s+and$", "", phrase.strip())
        if not phrase:
            fail(f"{where}: field {match.group(0)} has no name")
        found.append((phrase, *bit_range(match.group(1), match.group(2), where)))
    return found


# REGISTER MAP
def register_map(spec):
    where = "Registers"
    lines = section(spec, where)
    rows = list_table(lines, ["Offset", "Name", "Access", "Reset", "Fields"], where)
    ranges = {}
    for row in rows:
        for var, first, last in re.findall(r"\b([a-z]) from (\d+) to (\d+)\b", " ".join(row)):
            ranges[var] = (int(first), int(last))

    fifo_depth, word = sentence(section(spec, "Results"), r"(\d+)-entry status FIFO: (.*?)\.",
                                "Results")
    word_fields = positions(word, "status word")
    causes = {}
    for bit, cause, _ in list_table(section(spec, "Interrupts"), ["Bit", "Cause", "Raised when"],
                                    "Interrupts"):
        name = re.fullmatch(r"``(\w+)``", cause)
        if not name:
            fail(f"Interrupts: cause '{cause}' not understood")
        causes[name.group(1)] = number(bit, "Interrupts")

    registers = []
    fields = []
    counts = {}
    limits = {"SS_NUM": None}
    lsize_codes = []
    for offset, name, access, reset, text in rows:
        what = f"{where}: {name.strip('`') or offset}"
        if access not in ACCESS:
            fail(f"{what}: access '{access}' not understood")
        if reset:
            reset = number(reset, what)
        elif re.search(r"\breads? (?:return )?zero\b", text, re.I):
            reset = 0
        else:
            fail(f"{what}: no reset value")

        # Counters
        if name == "Counters":
            span = re.fullmatch(r"(0x[0-9A-F]+) to (0x[0-9A-F]+)", offset)
            width = re.search(r"(\d+)-bit saturating", text)
            if not span or not width or "any write clears" not in text:
                fail(f"{what}: counter row not understood")
            start, names = sentence(lines, r"The counters are, in address order from "
                                    r"(0x[0-9A-F]+): (.*?)\.", where)
            names = re.findall(r"``(\w+)``", re.sub(r"\([^)]*\)", "", names))
            first, last = int(span.group(1), 0), int(span.group(2), 0)
            if int(start, 0) != first or (last - first) // 4 + 1 != len(names):
                fail(f"{what}: {len(names)} counters named from {start}, the row spans {offset}")
            for step, counter in enumerate(names):
                registers.append((counter, 1, first + 4 * step, 0, "COUNTER", reset))
                fields.append((counter, "COUNT", 0, 0, int(width.group(1)), "CNT", False))
            continue

        # Register and its instances
        named = re.fullmatch(r"``(\w+)(?:\[([a-z])\])?``", name)
        placed = re.fullmatch(r"(0x[0-9A-F]+)(?: \+ (\d+)([a-z]))?", offset)
        if not named or not placed or named.group(2) != placed.group(3):
            fail(f"{what}: name or offset '{offset}' not understood")
        reg, var = named.group(1), named.group(2)
        if var and ranges.get(var, (None,))[0] != 0:
            fail(f"{what}: no range from 0 for {var}")
        count = ranges[var][1] + 1 if var else 1
        registers.append((reg, count, int(placed.group(1), 0), int(placed.group(2) or 0), access,
                          reset))
        counts[reg] = count

        # Fields
        found = []
        address = ADDRESS.fullmatch(text)
        lsize = LSIZE.search(text)
        if address:
            lsb, width = bit_range(address.group(1), address.group(2), what)
            if address.group(3):
                lsb, inner = bit_range(address.group(3), address.group(4), what)
                if inner != width:
                    fail(f"{what}: {width} address bits in a field of {inner}")
            found.append(("address", lsb, width))
        elif lsize:
            stride, width = int(lsize.group(2)), int(lsize.group(3)) + 1
            codes = LSIZE_CODES.search(text)
            if width != stride or not codes:
                fail(f"{what}: list size field not understood")
            field, stem = field_name(reg, "search space list size", what)
            fields += [(reg, field, space, stride * space, width, stem, True)
                       for space in range(32 // stride)]
            limits["SS_NUM"] = 32 // stride
            for code, size in zip(codes.groups()[:3], codes.groups()[3:6]):
                limits[f"LSIZE_{size}"] = int(code)
            limits[f"LSIZE_{codes.group(8)}_DEFAULT"] = int(codes.group(7))
        elif POSITION.search(text):
            found = positions(text, what)
            codes = LSIZE_CODES.search(text)
            if codes:
                lsize_codes.append((what, codes.groups()))
        elif re.search(r"\bOne bit per cause\b", text):
            fields += [(reg, cause, 0, bit, 1, f"IRQ_{cause}", False)
                       for cause, bit in causes.items()]
        elif re.search(r"\bstatus word\b", text):
            found = word_fields

        # A field of the whole word needs no macro
        for phrase, lsb, width in found:
            if width < 32:
                field, stem = field_name(reg, phrase, what)
                fields.append((reg, field, 0, lsb, width, stem, False))

    # Every other list size field must use the codes of the search spaces
    for what, codes in lsize_codes:
        for code, size in zip(codes[:3], codes[3:6]):
            if limits.get(f"LSIZE_{size}") != int(code):
                fail(f"{what}: list size code {code} for L = {size} differs from NS_SS_LSIZE")
        if limits.get(f"LSIZE_{codes[7]}_DEFAULT") != int(codes[6]):
            fail(f"{what}: list size code {codes[6]} differs from NS_SS_LSIZE")

    limits["STATUS_FIFO_DEPTH"] = int(fifo_depth)
    limits["IRQ_ALL"] = sum(1 << bit for bit in causes.values())
    limits["ID_VALUE"] = next((reg[5] for reg in registers if reg[0] == "ID"), None)
    limits["RNTI_NUM"] = counts.get("NS_RNTI")
    limits["CORESET_NUM"] = counts.get("NS_CORESET_GEOM")
    limits["AL_NUM"] = counts.get("NS_ESC_THRESHOLD")
    limits["PBCH_NUM"] = counts.get("NS_PBCH_JOB")
    limits["PBCH_RECORD_BASE"] = int(sentence(
        section(spec, "Results"), r"every enabled PBCH job ``p`` one at result address "
        r"``\+ 32 x \((\d+) \+ p\)``", "Results"))
    uci_max, uci_kept = sentence(section(spec, "UCI jobs"),
                                 r"A count above (\d+) is taken as (\d+)", "UCI jobs")
    if uci_max != uci_kept:
        fail("UCI jobs: UCI count limit not understood")
    limits["UCI_MAX"] = int(uci_max)
    limits["UCI_RECORD_BASE"] = int(sentence(
        section(spec, "Results"), r"every UCI job ``u`` of the slot's count one at result address "
        r"``\+ 32 x \((\d+) \+ u\)``", "Results"))
    missing = [name for name, value in limits.items() if value is None]
    if missing:
        fail(f"{where}: no register gives {', '.join(missing)}")
    return registers, fields, limits


# DESCRIPTOR, RECORD AND STATUS CODES
def layout(spec, title, prefix, size_name, size_pattern):
    lines = section(spec, title)
    values = {size_name: int(sentence(lines, size_pattern, title))}
    for span, field, _ in list_table(lines, ["Bits", "Field", "Description"], title):
        if field == "reserved":
            continue
        name = re.fullmatch(r"``(\w+)``", field)
        bits = re.fullmatch(r"(\d+)(?::(\d+))?", span)
        if not name or not bits:
            fail(f"{title}: field '{field}' at '{span}' not understood")
        lsb, width = bit_range(bits.group(1), bits.group(2), title)
        values[f"{prefix}_{name.group(1).upper()}_LSB"] = lsb
        values[f"{prefix}_{name.group(1).upper()}_BITS"] = width
    return values


def spec_values(spec):
    values = layout(spec, "Descriptors", "DESC", "DESC_BYTES", r"A descriptor is (\d+) bytes")
    values.update(layout(spec, "Results", "REC", "RECORD_BYTES", r"one record of (\d+) bytes"))
    values.update(layout(spec, "UCI jobs", "UCI_DESC", "UCI_DESC_BYTES",
                         r"(\d+) bytes per descriptor"))
    for code, status, _ in list_table(section(spec, "Results"), ["Code", "Status", "Meaning"],
                                      "Results"):
        name = re.fullmatch(r"``(\w+)``", status)
        if not name:
            fail(f"Results: status '{status}' not understood")
        values[f"ST_{name.group(1)}"] = number(code, "Results")
    over, kept = sentence(section(spec, "Slots"), r"A table count over (\d+) is accepted as (\d+)",
                          "Slots")
    if over != kept:
        fail("Slots: table count limit not understood")
    values["TABLE_MAX"] = int(over)
    values["REC_METRIC_NO_ESC"] = int(sentence(
        section(spec, "List size and escalation"),
        r"A job whose escalation metric is (\d+) never escalates", "List size and escalation"))
    return values


# MATCH AND WRITE
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("header", type=Path)
    parser.add_argument("spec", type=Path)
    parser.add_argument("out", type=Path)
    args = parser.parse_args()

    macros = header_macros(args.header)
    spec = sections(args.spec)
    registers, fields, values = register_map(spec)
    values.update(spec_values(spec))
    used = set()
    errors = []

    def use(macro, params, what):
        if macro not in macros:
            errors.append(f"{what} has no header macro {macro}")
        elif macros[macro] != params:
            errors.append(f"{macro} takes {macros[macro]} arguments, {what} needs {params}")
        else:
            used.add(macro)
            return True
        return False

    reg_rows = []
    for name, count, base, stride, access, reset in registers:
        macro = f"ATL_{name}"
        if not use(macro, int(count > 1), f"register {name}"):
            continue
        for index in range(count):
            call = f"{macro}({index})" if count > 1 else macro
            reg_rows.append(f'"{name}", {index}, "{call}", {call}, 0x{base + stride * index:03X}, '
                            f'"{access}", 0x{reset:08X}, {count}')

    # A one-bit field may have a bare macro for its mask, and any field a shift macro
    field_rows = []
    for reg, name, index, lsb, width, stem, indexed in fields:
        what = f"field {reg} {name}"
        arg = f"({index})" if indexed else ""
        mask = f"ATL_{stem}" if width == 1 and f"ATL_{stem}_MASK" not in macros \
            else f"ATL_{stem}_MASK"
        shift = f"ATL_{stem}_SHIFT"
        if not use(mask, int(indexed), what):
            continue
        label, shift_value = mask + arg, "0, 0"
        if shift in macros and use(shift, int(indexed), what):
            label, shift_value = f"{shift}{arg}, {mask}{arg}", f"1, {shift}{arg}"
        field_rows.append(f'"{reg}", "{name}", {index}, "{label}", {mask}{arg}, {shift_value}, '
                          f'{lsb}, {width}')

    value_rows = []
    for name, value in sorted(values.items()):
        if use(f"ATL_{name}", 0, f"specification value {name} ({value})"):
            value_rows.append(f'"ATL_{name}", ATL_{name}, {value}')

    errors += [f"header macro {macro} matches no entry of the specification"
               for macro in macros if macro not in used]
    if errors:
        for message in errors:
            print(f"hdr_table: {message}", file=sys.stderr)
        sys.exit(1)

    text = ""
    for kind, name, rows in (("reg_row_t", "regs", reg_rows), ("field_row_t", "fields", field_rows),
                             ("value_row_t", "values", value_rows)):
        text += f"static const {kind} {name}[] = {{\n" + \
            "".join(f"    {{{row}}},\n" for row in rows) + "};\n"
    args.out.parent.mkdir(parents=True, exist_ok=True)
    if not args.out.exists() or args.out.read_text() != text:
        args.out.write_text(text)
    print(f"{args.header.name}: {len(macros)} macros, every one in the specification, "
          f"{len(reg_rows)} registers, {len(field_rows)} fields, {len(value_rows)} values")


if __name__ == "__main__":
    main()
