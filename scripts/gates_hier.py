#!/usr/bin/env python3
# ============================================================================
# gates_hier.py : netlist split for hierarchical Verilation
# ============================================================================
"""Split a Yosys netlist into one Verilator library per unit module.

Verilator writes escaped module and port names (pa_decomp$pa_lsr_top.u_eye0
or axi.arvalid) unchanged into a --lib-create wrapper, where they do not
parse. The copy gives every escaped module name, port name and named pin a
plain identifier and stops on a collision. Nothing else in the netlist
changes.
"""

import argparse
import re
import sys
from pathlib import Path

IDENTIFIER = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
ESCAPED = re.compile(r"\\(\S+)(?=\s)")
DECLARATION = re.compile(r"^\s*(?:input|output|inout|wire|reg)\b(?:\s*\[[^]]*\])?\s+([A-Za-z_][A-Za-z0-9_$]*)\s*;")
PIN = re.compile(r"^(\s*\.)([A-Za-z_][A-Za-z0-9_]*)(?=\s*\()")

# Verilator prefixes __SYM__ to a wrapper port named like a C++ word
CXX_WORDS = set("""
abort alignas alignof and_eq atomic_cancel atomic_commit atomic_noexcept auto bit_vector bitand bitor bool
break case catch cdecl char char16_t char32_t class compl complex concept const const_cast const_iterator
const_reference constexpr continue decltype default delete double dynamic_cast else enum explicit export
extern false float friend goto huge import inline interrupt iterator long module mutable namespace near
noexcept not_eq nullptr operator or_eq override pascal private protected public queue reference register
reinterpret_cast requires restrict return short signed sizeof stack static static_assert static_cast struct
switch synchronized template this thread_local throw transaction_safe transaction_safe_dynamic true type_info
typedef typeid typename uint16_t uint32_t uint8_t union unsigned using virtual void volatile wchar_t while
xor_eq sc_clock sc_in sc_inout sc_out sc_signal sensitive sensitive_neg sensitive_pos
""".split())
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")


def plain(name):
    if IDENTIFIER.fullmatch(name):
        return name
    text = re.sub(r"_+", "_", re.sub(r"[^A-Za-z0-9_]", "_", name)).strip("_")
    return text if text and not text[0].isdigit() else "n_" + text


def unescaped(name):
    return name[1:] if name.startswith("\\") else name


def split_modules(lines):
    """Yield (name, lines) for every module with the attributes ahead of it."""
    pending, body, name = [], None, None
    for line in lines:
        if body is None:
            if line.startswith("module "):
                name = unescaped(re.split(r"[\s(]", line[len("module "):], maxsplit=1)[0])
                body, pending = pending + [line], []
            elif line.strip():
                pending.append(line)
            continue
        body.append(line)
        if line.startswith("endmodule"):
            yield name, body
            body = None
    if body is not None:
        sys.exit("gates_hier: module %s has no endmodule" % name)


def port_names(body):
    header = ""
    for line in body:
        if header or line.startswith("module "):
            header += line
            if ");" in line:
                break
    return [unescaped(item.strip()) for item in header[header.index("(") + 1:header.rindex(")")].split(",")
            if item.strip()]


def clock_wrapper(path):
    """Make a library wrapper call seq_update on every edge of its clock inputs."""
    text = path.read_text()
    declaration = re.search(r"import \"DPI-C\" function longint \w+_protectlib_seq_update\(([^;]*)\);", text)
    if not declaration:
        # A library without a clock has only combo_update
        return
    # An edge of a vector is that of its bit 0, so every bit is named
    bits = []
    for high, low, name in re.findall(r"\binput logic (?:\[(\d+):(\d+)\]\s*)?(\w+)", declaration.group(1)):
        if high:
            bits += ["%s[%d]" % (name, bit) for bit in range(int(low), int(high) + 1)]
        else:
            bits.append(name)
    match = re.search(r"always @\(([^)]*)\) begin\n\s*\w+_protectlib_combo_ignore", text)
    if not bits or not match:
        sys.exit("gates_hier: no clock process in %s" % path)
    # One bit a line, because Verilator limits the tokens on a line
    events = " or\n        ".join("posedge %s or negedge %s" % (bit, bit) for bit in bits)
    path.write_text(text[:match.start(1)] + events + text[match.end(1):])


def write_if_changed(path, text):
    # An unchanged file keeps its time stamp, so make rebuilds only what changed
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--wrapper":
        clock_wrapper(Path(sys.argv[2]))
        return
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", default="pa_lsr_top")
    arguments = parser.parse_args()
    output = Path(arguments.output).resolve()
    sources = output / "netlist"
    libraries = output / "lib"
    sources.mkdir(parents=True, exist_ok=True)
    libraries.mkdir(exist_ok=True)

    with open(arguments.netlist) as handle:
        modules = list(split_modules(handle))

    # ========================================================================
    # Plain names
    # ========================================================================
    module_names = {}
    for name, _ in modules:
        if plain(name) in module_names.values():
            sys.exit("gates_hier: module name %s is taken twice" % plain(name))
        module_names[name] = plain(name)

    # A plain port name that is already taken in the module (the RTL may hold
    # a variable stream_valid beside the port stream.valid) gets a suffix, and
    # the pins of its instances follow the port map of the child.
    port_maps = {}
    for name, body in modules:
        taken = set()
        for line in body:
            match = DECLARATION.match(line) or INSTANCE.match(line)
            if match:
                taken.add(match.group(match.lastindex))
        renamed = {}
        for port in port_names(body):
            if plain(port) != port:
                new_name = plain(port)
                while new_name in taken or new_name in renamed.values():
                    new_name += "_port"
                renamed[port] = new_name
        port_maps[name] = renamed

    # ========================================================================
    # Module files
    # ========================================================================
    children = {}
    files = []
    for name, body in modules:
        own_ports = port_maps[name]
        used = []

        def substitute(match):
            escaped = match.group(1)
            if escaped in module_names:
                return module_names[escaped]
            if match.start() > 0 and match.string[match.start() - 1] == ".":
                # Pin of a unit instance, named as its port is in the copy
                return port_maps[current_child].get(escaped, plain(escaped))
            return own_ports.get(escaped, match.group(0))

        text = []
        in_unit = False
        current_child = None
        for line in body:
            match = INSTANCE.match(line)
            if match and unescaped(match.group(1)) in module_names:
                current_child = unescaped(match.group(1))
                child = module_names[current_child]
                if child not in used:
                    used.append(child)
                in_unit = True
            elif in_unit:
                line = PIN.sub(lambda pin: pin.group(1) + "__SYM__" * (pin.group(2) in CXX_WORDS) + pin.group(2), line)
                in_unit = not line.rstrip().endswith(");")
            if "\\" in line and not line.lstrip().startswith("(*"):
                line = ESCAPED.sub(substitute, line)
            text.append(line)
        path = sources / (module_names[name] + ".v")
        write_if_changed(path, "".join(text))
        files.append(path)
        children[module_names[name]] = used
    for old in sources.glob("*.v"):
        if old not in files:
            old.unlink()

    top = arguments.top
    if top not in children:
        sys.exit("gates_hier: no top module %s" % top)
    order = []

    def visit(block):
        if block not in order:
            for child in children[block]:
                visit(child)
            order.append(block)

    visit(top)
    blocks = order[:-1]

    # ========================================================================
    # Make rules and file list
    # ========================================================================
    # Verilation and compile are separate commands, because verilator --build
    # holds the whole unit in memory while gcc runs.
    #
    # Verilator writes the seq_update call of a wrapper in a process that
    # waits on the clock level, and 5.052 at times skips that call when a
    # delayed process of the testbench wakes in the same time step as the
    # clock edge. Adding the data inputs to that wait is no cure, because the
    # scheduler then orders the process as combinational logic behind the
    # flops of the parent, and the library captures the data of the next
    # cycle. Every wrapper is therefore rewritten to wait on both edges of
    # each input of seq_update. Both are needed, because the library finds
    # its own edges from the levels it is given. Verilator also counts some
    # data ports of a parent library as clocks (the eye and fill path pass
    # many on to their units unchanged), and those are listed bit by bit.
    def archive(block):
        return "%s/V%s/lib%s.a" % (libraries, block, block)

    def wrapper(block):
        return "%s/V%s/%s.sv" % (libraries, block, block)

    rules = ["# Set BLOCK_FLAGS, SUPPORT_FILES and COMPILE_FLAGS on the make command line",
             "VERILATOR ?= verilator", "", ".PHONY: all", "all: " + " ".join(archive(block) for block in blocks), ""]
    for block in blocks:
        folder = "%s/V%s" % (libraries, block)
        log = "%s/%s" % (libraries, block)
        source = "%s/%s.v" % (sources, block)
        rules += [
            "%s: %s" % (archive(block), " ".join([archive(child) for child in children[block]] + [source])),
            "\t@echo \"$$(date +%%T) verilating %s\"" % block,
            "\t@$(VERILATOR) --cc $(BLOCK_FLAGS) --top-module %s --prefix V%s --lib-create %s --Mdir %s %s"
            " $(SUPPORT_FILES) > %s.verilate.log 2>&1 || { tail -20 %s.verilate.log; exit 1; }"
            % (block, block, block, folder, " ".join([wrapper(child) for child in children[block]] + [source]),
               log, log),
            "\t@%s %s --wrapper %s" % (sys.executable, Path(__file__).resolve(), wrapper(block)),
            "\t@echo \"$$(date +%%T) compiling %s\"" % block,
            "\t@$(MAKE) --no-print-directory -C %s -f V%s.mk $(COMPILE_FLAGS) lib%s.a > %s.compile.log 2>&1 ||"
            " { tail -20 %s.compile.log; exit 1; }" % (folder, block, block, log, log),
            ""]
    write_if_changed(output / "blocks.mk", "\n".join(rules))

    # Parents ahead of their children, so that the linker resolves each library
    listed = ["%s/%s.v" % (sources, top)] + [wrapper(child) for child in children[top]]
    listed += [archive(block) for block in reversed(blocks)]
    write_if_changed(output / "top.f", "\n".join(listed) + "\n")

    with open(output / "names.txt", "w") as handle:
        for old, new in sorted(module_names.items()):
            handle.write("%s %s\n" % (new, old))
    print("gates_hier: %d modules, %d unit libraries in %s" % (len(modules), len(blocks), output))


if __name__ == "__main__":
    main()
