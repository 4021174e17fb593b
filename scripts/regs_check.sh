#!/usr/bin/env bash
# Register header against the register block RTL
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
header=${REGS_HEADER:-include/bn_noc_regs.h}
csr=${REGS_CSR:-rtl/csr/bn_csr.sv}
pkg=rtl/bn_pkg.sv

for file in "$header" "$csr" "$pkg"; do
  if [ ! -f "$file" ]; then
    echo "regs   FAILED: $file is missing"
    exit 1
  fi
done

echo "regs   $header against $csr"
python3 - "$header" "$csr" "$pkg" <<'EOF'
import re
import sys

header_path, csr_path, pkg_path = sys.argv[1:4]
errors = []

# Header fields whose names differ from the RTL signals they stand for
FIELD_ALIASES = [
    ("GEOMETRY_TIER", "GEOMETRY_TIER_ID"),
    ("MODE_ROUTE", "MODE_ROUTE_MODE"),
    ("MODE_SEL", "MODE_SEL_MODE"),
    ("HOLD_INJECT", "HOLD_HOLD"),
    ("STATUS_MODE_HOLD", "STATUS_MODE_MATCH"),
]
MEMBER_ALIASES = [("_CONVENTIONAL", "_CONV")]


def fail(message):
    errors.append(message)
    print("regs   MISMATCH " + message)


# Read a SystemVerilog literal or named constant
def sv_value(text, names):
    text = text.strip()
    match = re.fullmatch(r"(\d*)'([hdbHDB])([0-9a-fA-F_]+)", text)
    if match:
        return int(match.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(2).lower()])
    if re.fullmatch(r"\d+", text):
        return int(text)
    if text in names:
        return names[text]
    raise ValueError(text)


def strip_comments(source):
    return re.sub(r"//[^\n]*", "", source)


pkg = strip_comments(open(pkg_path).read())
csr = strip_comments(open(csr_path).read())

# Collect the package constants, enum members and type widths
names = {}
for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", pkg):
    names[name] = int(value)
enums = {}
widths = {}
for body, type_name in re.findall(r"typedef\s+enum\s+logic\s*(?:\[[^\]]*\])?\s*\{([^}]*)\}\s*(\w+)\s*;", pkg):
    members = {}
    for item in body.split(","):
        member, _, value = item.partition("=")
        members[member.strip()] = sv_value(value, names)
    enums[type_name] = members
    names.update(members)
    widths[type_name] = max(1, max(members.values()).bit_length())
for high, type_name in re.findall(r"typedef\s+logic\s*\[([^\]:]+):0\]\s*(\w+)\s*;", pkg):
    widths[type_name] = eval(high, {}, dict(names)) + 1

# Collect the block's localparams
for _type, name, value in re.findall(r"localparam\s+(.*?)\s+(\w+)\s*=\s*([^;]+);", csr):
    try:
        names[name] = sv_value(value, names)
    except ValueError:
        pass
data_w = names["DATA_W"]
router_w = names["ROUTER_W"]

# Collect signal widths and types
signals = {}
for type_name, high, name in re.findall(
        r"(?:input|output)?\s*\b(logic|\w+_[et])\s+(?:\[\s*([^\]:]+):0\]\s*)?(\w+)\s*[;,]", csr):
    if type_name in enums:
        signals[name] = (widths[type_name], type_name)
    elif type_name in widths:
        signals[name] = (widths[type_name], None)
    elif high:
        try:
            signals[name] = (eval(high, {"__builtins__": {}}, dict(names)) + 1, None)
        except NameError:
            pass
    else:
        signals[name] = (1, None)

# Take each register's reset value from its first assignment, which is the reset branch
resets = {}
for name, value in re.findall(r"\b(\w+_q)\s*<=\s*([^;]+);", csr):
    if name not in resets:
        try:
            resets[name] = sv_value(value, names)
        except ValueError:
            resets[name] = None

# Split a concatenation into fields from the lowest bit
def fields_of(expression):
    expression = expression.strip()
    cast = re.fullmatch(r"DATA_W'\((.*)\)", expression)
    if cast:
        expression = cast.group(1).strip()
    if expression.startswith("{") and expression.endswith("}"):
        terms = [term.strip() for term in expression[1:-1].split(",")]
    else:
        terms = [expression]
    fields = []
    low = 0
    for term in reversed(terms):
        literal = re.fullmatch(r"(\d+)'[dbh][0-9a-fA-F]+", term)
        sized = re.fullmatch(r"(\d+)'\((\w+)\)", term)
        plain = re.fullmatch(r"!?(\w+)", term)
        if literal:
            width, name = int(literal.group(1)), None
        elif sized:
            width, name = int(sized.group(1)), sized.group(2)
        elif plain and plain.group(1) in signals:
            name = plain.group(1)
            width = signals[name][0]
        else:
            raise ValueError(term)
        if name:
            fields.append((name, low, width))
        low += width
    if low > data_w:
        raise ValueError(expression)
    return fields


# Resolve a register's read data through the named wires that compose it
def compose(expression):
    name = re.fullmatch(r"(?:DATA_W'\()?(\w+)\)?", expression.strip())
    if name and name.group(1) in ("geometry", "status_q"):
        target = name.group(1)
        match = re.search(r"assign\s+%s\s*=\s*([^;]+);" % target, csr)
        if not match:
            match = re.search(r"\b%s\s*<=\s*(\{[^;]+\})\s*;" % target, csr)
        return match.group(1)
    return expression


# Derive every expected header value from the RTL
expected = {}
optional = set()
read_bits = {}
per_router = {}
address = re.search(r"assign\s+word\s*=\s*apb\.paddr\[(\d+):2\]\s*;", csr)
if not address:
    fail("%s: the word decode was not found" % csr_path)
    sys.exit(1)
expected["REGS_SIZE"] = 1 << (int(address.group(1)) + 1)
expected["ROUTERS_PER_TIER"] = 1 << router_w

read_arms = dict(re.findall(r"\bWORD_(\w+)\s*:\s*read_data\s*=\s*([^;]+);", csr))
words = {name[5:]: value for name, value in names.items() if name.startswith("WORD_") and name != "WORD_W"}
for register, word in sorted(words.items(), key=lambda item: item[1]):
    expected[register] = 4 * word
    if register not in read_arms:
        fail("%s: WORD_%s has no read arm" % (csr_path, register))
        continue
    arm = read_arms[register].strip()
    if arm == "DATA_W'(pwr_state_bits)":
        continue
    if arm in names:
        expected[register + "_VALUE|" + register + "_RESET"] = names[arm]
        optional.add(register + "_VALUE|" + register + "_RESET")
        continue
    try:
        fields = fields_of(compose(arm))
    except (ValueError, AttributeError) as problem:
        fail("%s: read arm of WORD_%s not parsed (%s)" % (csr_path, register, problem))
        continue
    if len(fields) == 1 and fields[0][2] == data_w:
        continue
    reset = 0
    for name, low, width in fields:
        base = re.sub(r"_(q|i)$", "", name)
        key = register + "_" + base.upper()
        mask = ((1 << width) - 1) << low
        if len(fields) == 1:
            expected[register + "_MASK|" + key + "_MASK"] = mask
        else:
            expected[key + "_MASK"] = mask
            expected[key + "_SHIFT"] = low
            optional.add(key + "_SHIFT")
        type_name = signals.get(name, (0, None))[1]
        if type_name:
            for member, value in enums[type_name].items():
                expected[key + "_" + member.split("_", 1)[1]] = value
        if reset is not None and name in resets and resets[name] is not None:
            reset |= resets[name] << low
        else:
            reset = None
    if reset is not None:
        expected[register + "_RESET"] = reset
        optional.add(register + "_RESET")
    for name, low, width in fields:
        read_bits[re.sub(r"_(q|i)$", "", name)] = (low, width)

# Check that every written field lands where it is read back
writes = re.findall(r"\b(\w+?)(?:_q|_next)\s*<?=\s*(?:\w+'\()?apb\.pwdata\[(\d+)(?::(\d+))?\]", csr)
print("regs   %d written fields: %s" % (len(writes), " ".join(sorted(name for name, _, _ in writes))))
for name, high, low in writes:
    low = int(low if low else high)
    width = int(high) - low + 1
    if name not in read_bits:
        fail("%s: %s is written from pwdata but read back nowhere" % (csr_path, name))
    elif read_bits[name] != (low, width):
        fail("%s: %s is written from pwdata[%s:%d] but read back at bit %d, %d wide"
             % (csr_path, name, high, low, read_bits[name][0], read_bits[name][1]))

# Per-router fields and counter banks
stride = re.search(r"assign\s+pwr_state_bits\[(\d+)\*t\+:(\d+)\]\s*=\s*pwr_state_q\[t\]\s*;", csr)
if stride:
    step, width = int(stride.group(1)), int(stride.group(2))
    per_router["PWR_STATE_SHIFT"] = lambda t, step=step: step * t
    per_router["PWR_STATE_MASK"] = lambda t, step=step, width=width: ((1 << width) - 1) << (step * t)
    for member, value in enums["pwr_state_e"].items():
        expected[member] = value
else:
    fail("%s: the PWR_STATE packing was not found" % csr_path)
for name, bank in names.items():
    if name.startswith("BANK_"):
        per_router[name[5:]] = lambda t, bank=bank: 4 * ((bank << router_w) + t)

# Read the header, every line of which must parse
defines = {}
macros = {}
for number, line in enumerate(open(header_path), 1):
    text = line.strip()
    if text == "" or re.fullmatch(r"/\*.*\*/", text) or text in ("#ifndef BN_NOC_REGS_H", "#define BN_NOC_REGS_H", "#endif"):
        continue
    plain = re.fullmatch(r"#define\s+BN_NOC_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?", text)
    macro = re.fullmatch(r"#define\s+BN_NOC_(\w+)\(router\)\s+(\([0-9a-fA-Fxu\s\*\+<\(\)router]+\))", text)
    if plain:
        defines[plain.group(1)] = int(plain.group(2), 0)
    elif macro:
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", macro.group(2))
        macros[macro.group(1)] = lambda t, body=body: eval(body, {"__builtins__": {}}, {"router": t})
    else:
        fail("%s:%d: line not parsed: %s" % (header_path, number, text))


# Map a header name onto the RTL name it stands for
def canonical(name):
    for alias, rtl_name in FIELD_ALIASES:
        if name == alias or name.startswith(alias + "_"):
            name = rtl_name + name[len(alias):]
            break
    for alias, rtl_name in MEMBER_ALIASES:
        if name.endswith(alias):
            name = name[:-len(alias)] + rtl_name
    return name


# Compare every value both ways
matched = set()
checked = 0
for key, value in expected.items():
    choices = key.split("|")
    found = [name for name in defines if canonical(name) in choices]
    if not found:
        if key not in optional:
            fail("BN_NOC_%s is in the RTL but not in the header" % choices[-1])
        continue
    for name in found:
        matched.add(name)
        checked += 1
        if defines[name] != value:
            fail("BN_NOC_%s is 0x%X in the header and 0x%X in the RTL" % (name, defines[name], value))

# A field of a constant register has no RTL field, so it must tile the constant word
constants = [key.split("_VALUE|")[0] for key in expected if "_VALUE|" in key]
for register in constants:
    masks = {name: value for name, value in defines.items() if name.startswith(register + "_") and name.endswith("_MASK")}
    if masks:
        covered = 0
        for name, mask in masks.items():
            shift = defines.get(name[:-5] + "_SHIFT")
            if shift is None or mask == 0 or (mask >> shift) & 1 == 0 or (mask & covered):
                fail("BN_NOC_%s does not form a field of %s" % (name, register))
            covered |= mask
            matched.update({name, name[:-5] + "_SHIFT"})
            checked += 1
        if covered != (1 << data_w) - 1:
            fail("the fields of BN_NOC_%s do not cover its %d-bit constant" % (register, data_w))

for name in per_router:
    found = [macro for macro in macros if canonical(macro) == name]
    if not found:
        fail("BN_NOC_%s(router) is in the RTL but not in the header" % name)
        continue
    for macro in found:
        checked += 1
        for router in range(1 << router_w):
            if macros[macro](router) != per_router[name](router):
                fail("BN_NOC_%s(%d) is 0x%X in the header and 0x%X in the RTL"
                     % (macro, router, macros[macro](router), per_router[name](router)))
                break

for name in defines:
    if name not in matched:
        fail("BN_NOC_%s is in the header but not in the RTL" % name)
for name in macros:
    if canonical(name) not in per_router:
        fail("BN_NOC_%s(router) is in the header but not in the RTL" % name)

print("regs   %d header values and %d per-router macros compared" % (len(matched), len(macros)))
if errors:
    print("regs   FAILED with %d mismatches" % len(errors))
    sys.exit(1)
print("regs   header matches the register block")
EOF
