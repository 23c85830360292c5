#!/usr/bin/env python3
"""Netlist of the whole Secure-boot top level assembled from its layout units (make pnr-sta).

usage: assemble_netlist.py PNR_BUILD_DIR OUT_DIR
Every instance of a layout unit (a unit line of syn/pnr/units.txt, or a repeat of one: the same
module and non-local parameters directly under a glue level, as syn/pnr/check_units.py counts
it) takes its netlist from the unit's folder PNR_BUILD_DIR/UNIT: the routed netlist
(results/asap7/UNIT/base/hce_route.v) with its parasitics (hce_route.spef) when the unit is
routed (its hce_signoff.rpt exists), else the flow's synthesis netlist (1_2_yosys.v or
1_synth.v) without parasitics, else none: such a unit is synthesized with the glue. The rest
of the hierarchy (the glue levels' own cells and the units without a netlist) is synthesized
for ASAP7 by Yosys as syn/gl/gl_synth.tcl does, without flattening and without buffers on
wires through a level (slang front end with --keep-hierarchy: one module per instance, named
MODULE$hce_top.PATH; the unit instances are black boxes; ABC maps for the aclk period); it is
kept from an earlier run while its script is the same and no source is newer. Each unit
netlist is copied with its module renamed to its instance's module and without its
unconnected instances (tap, filler and decap cells), and its ports must equal the instance's
RTL ports (name, direction, range). Writes OUT_DIR/glue.v, OUT_DIR/units/*.v and
OUT_DIR/assembly.tcl (the netlists, the SPEF of each routed instance, the clock-gate
instances, the summary line) for syn/pnr/assemble_sta.tcl. Needs FLOW_HOME, slang and yosys.
Exits non-zero on any problem.
"""
import gzip
import json
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
import check_units  # noqa: E402  (the instance walk of the coverage check)

# Standard cells: the slow-corner libraries the flow synthesizes with (syn/synth_unit.sh).
STD_LIBS = ("AO_RVT_SS_nldm_211120", "INVBUF_RVT_SS_nldm_220122", "OA_RVT_SS_nldm_211120",
            "SIMPLE_RVT_SS_nldm_211120", "SEQ_RVT_SS_nldm_220123")
# RAM macros behind the ASAP7 RAM wrappers (syn/pnr/config.mk).
MACROS = ("fakeregfile_32x46", "fakeregfile_64x64", "fakeregfile_128x64", "fakeram7_64x21",
          "fakeram7_64x25", "fakeram7_64x28", "fakeram7_64x256", "fakeram7_128x64",
          "fakeram7_256x32", "fakeram7_256x34", "fakeram7_256x256", "fakeram7_2048x39")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(-?\d+):(-?\d+)\]\s*)?"
                     r"([^;]+);")


def fail(msg):
    sys.exit(f"assemble_netlist.py: {msg}")


def sources():
    """rtl/hce.f and rtl/cfg/secure_boot.f as absolute paths and -G arguments, with the ASAP7
    technology list in place of the generic one (as syn/pnr/run_unit.sh and syn/gl/run.sh)."""
    out = []

    def expand(f):
        f = os.path.realpath(f)
        if f == os.path.join(ROOT, "rtl", "tech", "tech.f"):
            f = os.path.join(ROOT, "rtl", "tech", "asap7", "tech.f")
        for line in open(f):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "-F":
                expand(os.path.join(os.path.dirname(f), fields[1]))
            elif fields[0].startswith("-G"):
                out.append(fields[0])
            else:
                out.append(os.path.realpath(os.path.join(os.path.dirname(f), fields[0])))
    expand(os.path.join(ROOT, "rtl", "hce.f"))
    expand(os.path.join(ROOT, "rtl", "cfg", "secure_boot.f"))
    seen = set()
    result = [x for x in out if not (x in seen or seen.add(x))]
    for f in result:
        if not f.startswith("-G") and not os.path.isfile(f):
            fail(f"missing source {f}")
    return result


def hierarchy(out):
    """Every instance of the Secure-boot top level: path -> (module, parameters, parent)."""
    ast = os.path.join(out, "ast.json")
    log = os.path.join(out, "slang.log")
    with open(log, "w") as f:
        rc = subprocess.call(["slang", "-q", "--top", "hce_top", "-F",
                              os.path.join(ROOT, "rtl", "hce.f"), "-F",
                              os.path.join(ROOT, "rtl", "cfg", "secure_boot.f"),
                              "--ast-json", ast], stdout=f, stderr=subprocess.STDOUT)
    if rc != 0:
        fail(f"slang failed (see {log})")
    tree = json.load(open(ast))
    os.remove(ast)
    found, problems = check_units.hierarchy(tree)
    if found is None:
        fail("no instance hce_top in slang's AST")
    if problems:
        fail("; ".join(problems))
    return found


def sta_path(path, found):
    """The instance path as OpenSTA names it: instance names (a generate block's prefix kept,
    as Yosys names the cell) joined by '/', hce_top left out."""
    names = []
    while path != "hce_top":
        parent = found[path][2]
        names.append(path[len(parent) + 1:])
        path = parent
    return "/".join(reversed(names))


def ports(text, what):
    """The ports of the first module of a Verilog netlist: name -> (direction, range)."""
    result = {}
    m = re.search(r"^\s*module\s", text, re.M)
    if m is None:
        fail(f"{what}: no module")
    end = text.find("endmodule", m.end())
    for line in text[m.end():end].splitlines():
        p = PORT_RE.match(line)
        if not p:
            continue
        direction, msb, lsb, names = p.groups()
        rng = None if msb is None else (int(msb), int(lsb))
        for name in names.split(","):
            name = name.strip()
            if name.startswith("\\"):
                name = name[1:]
            if not name:
                fail(f"{what}: can't parse port line {line.strip()!r}")
            result[name] = (direction, rng)
    if not result:
        fail(f"{what}: no ports found")
    return result


def stub_modules(path):
    """Module name -> Verilog text of each black box that Yosys wrote."""
    text = open(path).read()
    mods = {}
    for m in re.finditer(r"^module\s+(\\\S+|\w+)\s*\(.*?^endmodule", text, re.M | re.S):
        name = m.group(1)
        mods[name[1:] if name.startswith("\\") else name] = m.group(0)
    return mods


def rename_module(text, rtl_module, new_name, what):
    """The unit netlist with its one module renamed to new_name (an escaped identifier)."""
    heads = re.findall(r"^\s*module\s+(\\\S+|\w+)", text, re.M)
    if heads != [rtl_module]:
        fail(f"{what}: expected one module {rtl_module}, found {heads}")
    return re.sub(r"^(\s*)module\s+" + re.escape(rtl_module) + r"(?=[\s(])",
                  lambda m: f"{m.group(1)}module \\{new_name} ", text, count=1, flags=re.M)


def tcl_list(items):
    return "[list " + " ".join("{" + i + "}" for i in items) + "]"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: assemble_netlist.py PNR_BUILD_DIR OUT_DIR")
    build, out = sys.argv[1], sys.argv[2]
    flow = os.environ.get("FLOW_HOME") or fail("FLOW_HOME must point at the OpenROAD flow")
    if not os.path.isdir(build):
        fail(f"no folder {build}")
    os.makedirs(os.path.join(out, "units"), exist_ok=True)
    os.makedirs(os.path.join(out, "lib"), exist_ok=True)
    if os.path.exists(os.path.join(out, "assembly.tcl")):
        os.remove(os.path.join(out, "assembly.tcl"))
    for old in os.listdir(os.path.join(out, "units")):
        os.remove(os.path.join(out, "units", old))

    problems = []
    units, glue, none = check_units.read_units(os.path.join(HERE, "units.txt"), problems)
    if problems:
        fail("; ".join(problems))
    found = hierarchy(out)
    glue_paths = [p for p, _ in glue]
    kinds = {}
    for unit, (path, _) in units.items():
        if path not in found:
            fail(f"unit {unit}: no instance {path}")
        kinds.setdefault(found[path][:2], unit)
    # Every layout instance: the units, and the repeats of a unit directly under a glue level.
    inst_unit = {path: unit for unit, (path, _) in units.items()}
    for path, (module, params, parent) in found.items():
        if path not in inst_unit and parent in glue_paths and (module, params) in kinds \
                and path not in glue_paths:
            inst_unit[path] = kinds[(module, params)]

    # The netlist of each unit, by what its folder holds.
    source = {}
    for unit in units:
        res = os.path.join(build, unit, "results", "asap7", unit, "base")
        signoff = os.path.join(build, unit, "reports", "asap7", unit, "base", "hce_signoff.rpt")
        if os.path.isfile(signoff):
            v, spef = os.path.join(res, "hce_route.v"), os.path.join(res, "hce_route.spef")
            for f in (v, spef):
                if not os.path.isfile(f):
                    fail(f"unit {unit} is routed ({signoff}) but {f} is missing (run_unit.sh "
                         f"STAGE=report writes it)")
            source[unit] = ("routed", v, spef)
        else:
            synth = [f for f in (os.path.join(res, "1_2_yosys.v"), os.path.join(res, "1_synth.v"))
                     if os.path.isfile(f)]
            source[unit] = ("synth", synth[0], None) if synth else ("glue", None, None)

    # Yosys: the hierarchy with one module per instance, the unit instances with a netlist as
    # black boxes (their ports written to stubs.v), the rest synthesized for ASAP7.
    libs = []
    for name in STD_LIBS:
        src = os.path.join(flow, "platforms", "asap7", "lib", "NLDM", f"asap7sc7p5t_{name}.lib")
        dst = os.path.join(out, "lib", os.path.basename(src))
        if not os.path.isfile(dst):
            if os.path.isfile(src + ".gz"):
                with gzip.open(src + ".gz", "rb") as fi, open(dst + ".tmp", "wb") as fo:
                    shutil.copyfileobj(fi, fo)
            elif os.path.isfile(src):
                shutil.copyfile(src, dst + ".tmp")
            else:
                fail(f"missing liberty {src}")
            os.replace(dst + ".tmp", dst)
        libs.append(dst)
    macro_libs = [os.path.join(flow, "platforms", "asap7", "lib", "NLDM", f"{m}.lib")
                  for m in MACROS]
    for f in macro_libs:
        if not os.path.isfile(f):
            fail(f"missing liberty {f}")
    std_lib_args = " ".join(f"-liberty {{{lib}}}" for lib in libs)
    boxed = {p: f"{found[p][0]}${p}" for p, u in inst_unit.items() if source[u][0] != "glue"}
    # The top module keeps its name; every other instance's module is MODULE$PATH.
    glue_mods = [p if p == "hce_top" else f"{found[p][0]}${p}" for p in glue_paths]
    flow_dir = os.path.join(flow, "platforms")
    dont_use = " ".join(f"-dont_use {c}" for c in ("*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*"))
    lines = [
        "yosys -import",
        f"foreach lib {tcl_list(libs + macro_libs)} {{",
        "  read_liberty -overwrite -setattr liberty_cell -lib $lib",
        "}",
        "read_slang -D SYNTHESIS --ignore-assertions --top hce_top --keep-hierarchy "
        + " ".join(f"--blackboxed-module {m}" for m in MACROS) + " "
        + " ".join("{" + s + "}" for s in sources()),
        "setattr -unset init",
        "hierarchy -check -top hce_top",
    ]
    for path, mod in zip(glue_paths, glue_mods):
        lines.append(f"select -assert-mod-count 1 {{{mod}}}")
        # The RAM wrappers and macros are inside units (a unit may be a RAM wrapper), never in
        # a glue level's own cells.
        own_units = " ".join(f"{{{p[len(path) + 1:]}}} %d" for p in inst_unit
                             if found[p][2] == path)
        lines += [f"yosys cd {{{mod}}}",
                  f"select -assert-none t:hce_tech_ram_* t:hce_asap7_* t:fake* %u %u {own_units}",
                  "yosys cd .."]
    for mod in boxed.values():
        lines.append(f"select -assert-mod-count 1 {{{mod}}}")
        lines.append(f"blackbox {{{mod}}}")
    boxes = " ".join("{=" + m + "}" for m in boxed.values())
    lines += [
        "hierarchy -top hce_top",
        # "=" lets a name match a black box.
        f"select -assert-mod-count {len(boxed)} {boxes}" if boxed else "select -none",
        f"select {boxes}" if boxed else "select -none",
        f"write_verilog -noattr -blackboxes -selected {{{os.path.join(out, 'stubs.v')}}}",
        "select -clear",
        f"synth -top hce_top -run :fine -noabc -extra-map "
        f"{{{flow_dir}/common/lcu_kogge_stone.v}}",
        f"synth -top hce_top -run fine: -noabc -extra-map {{{flow_dir}/common/lcu_kogge_stone.v}}",
        "opt -purge",
        f"techmap -map {{{flow_dir}/asap7/yoSys/cells_latch_R.v}}",
        "yosys rename -wire",
        f"dfflibmap -liberty {{{libs[-1]}}} {dont_use}",
        "opt",
        "setundef -zero",
        f"set f [open {{{os.path.join(out, 'abc.constr')}}} w]",
        'puts $f "set_driving_cell BUFx2_ASAP7_75t_R\\nset_load 3.898"',
        "close $f",
        f"abc -script {{{flow}/scripts/abc_speed.script}} {std_lib_args} {dont_use} "
        f"-constr {{{os.path.join(out, 'abc.constr')}}} -D 2000",
        "splitnets",
        "opt_clean -purge",
        # No buffer on a wire from an input straight to an output: a glue wire stays ideal
        # (the netlist keeps it as an assign), and a clock or reset passing a level drives its
        # loads directly.
        "hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L",
        "check -assert -mapped",
        f"tee -q -o {{{os.path.join(out, 'glue_stat.rpt')}}} stat {std_lib_args}",
        f"write_verilog -noattr -noexpr -nohex -nodec {{{os.path.join(out, 'glue.v.tmp')}}}",
    ]
    # The glue netlist of an earlier run is kept when its script (sources, black boxes and
    # steps) is the same and no source is newer.
    script = os.path.join(out, "glue.tcl")
    glue_v = os.path.join(out, "glue.v")
    text = "\n".join(lines) + "\n"
    newest = max(os.path.getmtime(f) for f in sources() + libs + macro_libs
                 if not f.startswith("-G"))
    if (os.path.isfile(script) and open(script).read() == text and os.path.isfile(glue_v)
            and os.path.isfile(os.path.join(out, "stubs.v"))
            and os.path.getmtime(glue_v) > max(newest, os.path.getmtime(script))):
        print(f"assemble_netlist.py: glue netlist up to date ({glue_v})", flush=True)
    else:
        for old in (glue_v, os.path.join(out, "stubs.v")):
            if os.path.exists(old):
                os.remove(old)
        with open(script, "w") as f:
            f.write(text)
        log = os.path.join(out, "yosys.log")
        n_glue = sum(1 for u in inst_unit.values() if source[u][0] == "glue")
        print(f"assemble_netlist.py: synthesizing the glue and {n_glue} unit instances without "
              f"a netlist (log {log})", flush=True)
        env = dict(os.environ, TMPDIR="/tmp")
        # Yosys' warnings (black boxes ignored by its passes) stay in the log.
        if subprocess.call(["yosys", "-q", "-l", log, "-c", script], env=env,
                           stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL) != 0:
            errors = [line.strip() for line in open(log) if line.startswith("ERROR")]
            fail(f"Yosys failed (see {log}): " + "; ".join(errors[:3]))
        os.replace(os.path.join(out, "glue.v.tmp"), glue_v)

    # Unit netlists: renamed to their instance's module, ports checked against the RTL's.
    stubs = stub_modules(os.path.join(out, "stubs.v"))
    netlists = [glue_v]
    spefs = []
    count = {"routed": [0, set()], "synth": [0, set()], "glue": [0, set()]}
    errors = []
    for path in sorted(inst_unit):
        unit = inst_unit[path]
        kind, v, spef = source[unit]
        count[kind][0] += 1
        count[kind][1].add(unit)
        if kind == "glue":
            continue
        mod = boxed[path]
        if mod not in stubs:
            fail(f"{path}: Yosys wrote no black box {mod}")
        rtl = ports(stubs[mod], f"RTL ports of {path}")
        text = open(v).read()
        net = ports(text, v)
        if rtl != net:
            def show(p):
                return "none" if p is None else p[0] + ("" if p[1] is None else " [%d:%d]" % p[1])
            diff = [f"{n}: RTL {show(rtl.get(n))}, netlist {show(net.get(n))}"
                    for n in sorted(set(rtl) | set(net)) if rtl.get(n) != net.get(n)]
            errors.append(f"{path} (unit {unit}, {v}): ports differ from the RTL's: "
                          + "; ".join(diff[:8]) + ("; ..." if len(diff) > 8 else ""))
            continue
        dst = os.path.join(out, "units", re.sub(r"[^\w.]", "_", path) + ".v")
        # Instances without a connection (the routed netlist's tap, filler and decap cells,
        # which have no liberty) carry no timing: left out, so that every cell must link.
        text = re.sub(r"^[ \t]*[\w$]+[ \t]+\S+[ \t]*\([ \t]*\)[ \t]*;[ \t]*\n", "", text,
                      flags=re.M)
        with open(dst, "w") as f:
            f.write(rename_module(text, found[path][0], mod, v))
        netlists.append(dst)
        if kind == "routed":
            spefs.append((sta_path(path, found), spef, unit))
    if errors:
        fail("unit netlists do not match the RTL:\n  " + "\n  ".join(errors))

    def part(kind, text):
        n, names = count[kind]
        return f"{n} {text} ({len(names)} units)"
    summary = ", ".join([part("routed", "routed with parasitics"),
                         part("synth", "from the flow's synthesis netlist without parasitics"),
                         part("glue", "synthesized with the glue")])
    cg = [p for p, u in inst_unit.items() if found[p][0] == "hce_cluster_cg"]
    with open(os.path.join(out, "assembly.tcl.tmp"), "w") as f:
        f.write("# Written by syn/pnr/assemble_netlist.py: the assembled Secure-boot netlist.\n")
        f.write(f"set hce_netlists {tcl_list(netlists)}\n")
        f.write("set hce_spef [list " + " ".join(f"[list {{{p}}} {{{s}}} {{{u}}}]"
                                                 for p, s, u in spefs) + "]\n")
        f.write(f"set hce_clock_gates {tcl_list(sta_path(p, found) for p in sorted(cg))}\n")
        f.write(f"set hce_units_summary {{{summary}}}\n")
    os.replace(os.path.join(out, "assembly.tcl.tmp"), os.path.join(out, "assembly.tcl"))
    print(f"assemble_netlist.py: {len(inst_unit)} layout unit instances: {summary}")


if __name__ == "__main__":
    main()
