#!/usr/bin/env python3
"""Read the layout reports of every unit of syn/pnr/units.txt and print one table.

usage: report.py PNR_BUILD_DIR
Per unit: hce_signoff.rpt (written by unit_report.tcl) and the detailed router's log. Fails on
an unrouted net, a router DRC violation, negative setup or hold slack at WC or BC, a missing
report or report section, or a line it can't parse. A unit's port-to-port paths (p2p) are shown
but judged by the assembled timing of the whole top level (PNR_BUILD_DIR/sta/hce_sta.rpt,
syn/pnr/assemble_sta.tcl), which must be there and show no negative setup or hold slack at WC
and BC. Exit status 1 on any failure. The result column names each unit's outcome; a unit
without reports shows its flow's last stage log.
"""
import os
import re
import sys

CORNERS = ("WC", "BC")
KEYS = {
    "summary": ("design", "cells", "macros", "area"),
    "routing": ("unrouted_nets",),
    "checks": ("max_slew_violations", "max_cap_violations"),
}
TIMING_KEYS = ("setup_wns", "setup_tns", "setup_path", "hold_wns", "hold_tns", "hold_path",
               "setup_p2p_wns", "setup_p2p_path", "hold_p2p_wns", "hold_p2p_path")
STA_KEYS = ("setup_wns", "setup_tns", "setup_path", "hold_wns", "hold_tns", "hold_path")


def units(root):
    for line in open(os.path.join(root, "syn", "pnr", "units.txt")):
        fields = line.split()
        if fields and not line.startswith("#") and fields[0] not in ("ports", "glue", "none"):
            yield fields[0]


def parse_signoff(path, errors):
    sections = {}
    current = None
    ended = False
    for n, line in enumerate(open(path), 1):
        line = line.rstrip("\n")
        if line == "end":
            ended = True
            continue
        m = re.fullmatch(r"section (summary|routing|checks|timing (WC|BC))", line)
        if m:
            current = sections.setdefault(m.group(1), {})
            continue
        m = re.fullmatch(r"(\w+) (.+)", line)
        if not m or current is None:
            errors.append(f"{path}:{n}: can't parse: {line!r}")
            continue
        key, value = m.groups()
        if key in ("unrouted_net",):
            current.setdefault(key, []).append(value)
        else:
            current[key] = value
    if not ended:
        errors.append(f"{path}: no end line (report cut short)")
    wanted = dict(KEYS, **{f"timing {c}": TIMING_KEYS for c in CORNERS})
    for section, keys in wanted.items():
        if section not in sections:
            errors.append(f"{path}: section {section} missing")
            continue
        for key in keys:
            if key not in sections[section]:
                errors.append(f"{path}: {section}: {key} missing")
    return sections


def drc_count(log, errors):
    counts = []
    for line in open(log):
        m = re.search(r"Number of violations = (\d+)", line)
        if m:
            counts.append(int(m.group(1)))
    if not counts:
        errors.append(f"{log}: no violation count of the detailed router")
        return None
    return counts[-1]


def flow_stage(base, unit):
    """Where the flow of an unreported unit stands: None if it never ran, else its last stage
    log (a stage that ended, well or not) and the stage still open (a .tmp.log), if any."""
    logs = os.path.join(base, "logs", "asap7", unit, "base")
    if not os.path.isdir(logs):
        return None
    names = sorted(f for f in os.listdir(logs) if f[:1].isdigit() and f.endswith(".log"))
    done = [f[:-4] for f in names if not f.endswith(".tmp.log")]
    open_ = [f[:-8] for f in names if f.endswith(".tmp.log")]
    text = f"last flow log {done[-1]}" if done else "no flow log"
    return text + (f", {open_[-1]} open" if open_ else "")


def number(text, what, errors):
    try:
        return float(text)
    except (TypeError, ValueError):
        errors.append(f"{what}: {text!r} is not a number")
        return None


def assembled(build, errors):
    """The assembled timing's verdict (syn/pnr/assemble_sta.tcl), as one line of text."""
    rpt = os.path.join(build, "sta", "hce_sta.rpt")
    if not os.path.isfile(rpt):
        errors.append(f"assembled timing: {rpt} missing (make pnr-sta)")
        return "not run"
    sta_errors = []
    sections = {}
    current = None
    ended = False
    for n, line in enumerate(open(rpt), 1):
        line = line.rstrip("\n")
        m = re.fullmatch(r"section (summary|timing (WC|BC))", line)
        if line == "end":
            ended = True
        elif m:
            current = sections.setdefault(m.group(1), {})
        elif current is not None and re.fullmatch(r"(\w+) (.+)", line):
            key, value = line.split(" ", 1)
            current[key] = value
        else:
            sta_errors.append(f"{rpt}:{n}: can't parse: {line!r}")
    if not ended:
        sta_errors.append(f"{rpt}: no end line (report cut short)")
    figures = []
    for c in CORNERS:
        t = sections.get(f"timing {c}")
        if t is None or any(k not in t for k in STA_KEYS):
            sta_errors.append(f"{rpt}: timing {c} missing or incomplete")
            continue
        for kind in ("setup", "hold"):
            wns = number(t[f"{kind}_wns"], f"assembled {c} {kind} WNS", sta_errors)
            if wns is None:
                continue
            figures.append(f"{c} {kind} {wns:.1f}")
            if wns < 0:
                sta_errors.append(f"assembled timing: {c} {kind} slack {wns:.1f} ps (TNS "
                                  f"{t[f'{kind}_tns']} ps), worst path {t[f'{kind}_path']}")
    summary = sections.get("summary", {})
    errors.extend(sta_errors)
    return (", ".join(figures) + f" ps ({summary.get('units', '?')})"
            if figures else "bad report")


def main():
    build = sys.argv[1]
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    rows = []
    errors = []
    for unit in units(root):
        base = os.path.join(build, unit)
        rpt = os.path.join(base, "reports", "asap7", unit, "base", "hce_signoff.rpt")
        log = os.path.join(base, "logs", "asap7", unit, "base", "5_2_route.log")
        row = {"unit": unit}
        rows.append(row)
        missing = [p for p in (rpt, log) if not os.path.isfile(p)]
        if missing:
            stage = flow_stage(base, unit)
            row["result"] = "not laid out" if stage is None else "no report"
            errors.append(f"{unit}: not laid out (no flow folder)" if stage is None else
                          f"{unit}: {', '.join(os.path.basename(p) for p in missing)} missing"
                          f" ({stage})")
            continue
        n_errors = len(errors)
        unit_errors = []
        s = parse_signoff(rpt, unit_errors)
        row["drc"] = drc_count(log, unit_errors)
        errors.extend(f"{unit}: {e}" for e in unit_errors)
        if unit_errors:
            row["result"] = "bad report"
            continue
        row["module"] = s["summary"]["design"]
        row["cells"] = s["summary"]["cells"]
        row["macros"] = s["summary"]["macros"]
        row["area"] = s["summary"]["area"]
        unrouted = number(s["routing"]["unrouted_nets"], f"{unit}: unrouted_nets", errors)
        if unrouted:
            errors.append(f"{unit}: {int(unrouted)} unrouted nets, e.g. "
                          + ", ".join(s["routing"].get("unrouted_net", [])[:3]))
        if row["drc"]:
            errors.append(f"{unit}: {row['drc']} router DRC violations")
        for c in CORNERS:
            t = s[f"timing {c}"]
            for kind in ("setup", "hold"):
                # "none": the unit has no path of this kind besides its port-to-port ones.
                wns = None if t[f"{kind}_wns"] == "none" else \
                    number(t[f"{kind}_wns"], f"{unit}: {c} {kind} WNS", errors)
                tns = number(t[f"{kind}_tns"], f"{unit}: {c} {kind} TNS", errors)
                row[f"{c}_{kind}"] = (wns, tns)
                if wns is not None and wns < 0:
                    errors.append(f"{unit}: {c} {kind} slack {wns:.1f} ps (TNS {tns:.1f} ps), "
                                  f"worst path {t[f'{kind}_path']}")
                p2p = t[f"{kind}_p2p_wns"]
                row[f"{c}_{kind}_p2p"] = None if p2p == "none" else \
                    number(p2p, f"{unit}: {c} {kind} port-to-port WNS", errors)
        row["result"] = "FAIL" if len(errors) > n_errors else "pass"
    head = ("unit", "cells", "macros", "area um2", "WC setup WNS/TNS ps", "WC hold WNS/TNS ps",
            "BC setup WNS/TNS ps", "BC hold WNS/TNS ps", "DRC", "p2p WC setup/BC hold ps",
            "result")
    table = [head]
    for r in rows:
        def pair(key):
            v = r.get(key)
            if not v:
                return "-"
            return "none" if v[0] is None else f"{v[0]:.1f} / {v[1]:.1f}"

        def p2p():
            if "WC_setup" not in r:
                return "-"
            return " / ".join("none" if r.get(k) is None else f"{r[k]:.1f}"
                              for k in ("WC_setup_p2p", "BC_hold_p2p"))
        table.append((r["unit"], r.get("cells", "-"), r.get("macros", "-"), r.get("area", "-"),
                      pair("WC_setup"), pair("WC_hold"), pair("BC_setup"), pair("BC_hold"),
                      "-" if r.get("drc") is None else str(r["drc"]), p2p(), r["result"]))
    widths = [max(len(str(row[i])) for row in table) for i in range(len(head))]
    for i, row in enumerate(table):
        print("  ".join(str(v).ljust(w) for v, w in zip(row, widths)).rstrip())
        if i == 0:
            print("  ".join("-" * w for w in widths))
    sta = assembled(build, errors)
    for e in errors:
        print(f"FAIL {e}")
    count = {k: sum(r["result"] == k for r in rows)
             for k in ("pass", "FAIL", "bad report", "no report", "not laid out")}
    print(f"make pnr: {len(rows)} units: " + ", ".join(f"{v} {k}" for k, v in count.items())
          + f"; assembled timing: {sta}; {'FAIL' if errors else 'pass'}")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
