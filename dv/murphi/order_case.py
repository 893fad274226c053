#!/usr/bin/env python3
# Order unit case files from the pipeline model

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(HERE, "order_pipeline.m")
DRAIN_CLOCKS = 200
FRAME = 64
RESERVED = 4

# Replays run at the specification's window and at 1x with four pixels, so the
# model's sample i is pixel i of the port mask (bit 4 * i)
REPLAY_SAMPLES = 4
REPLAY_WINDOW = 16
FULL_MASK = 0x1111

FORMAT = """\
# Format: one event per line, fields given as name and value.
#   cycle C dispatch lane L pos P tag T targets N intervals I0 .. credits R mask M
#   cycle C return lane L tag T target B last X interval I
#   cycle C retire lane L tag T target B from direct|parking
#   cycle C giveback lane L tag T credits R
# Cycle 0 is the first clock after reset. Frames of 64 clocks start at cycle 0,
# and the last 4 clocks of each frame carry no returning beat. A dispatch line
# gives the interval of each target's beat, the parking credits the quad takes
# and its sample mask in hexadecimal (bit 4 * pixel + sample, 0x1111 when the
# field is left out). Its ticket is its count of earlier dispatches at the
# position. Dispatch and return lines are the stimulus. Retire and giveback
# lines are the result of the order pipeline model. Retire lines are exact in
# their order per lane, and their cycle is the clock in which the model starts
# the beat in the retire pipeline. A giveback line is the clock in which a quad
# that can no longer park gives its credits back.
"""


def value(text):
    """Number from a trace value (plain, or a scalarset name such as tag_t_2)."""
    if text in ("true", "false"):
        return text == "true"
    if text == "Undefined":
        return None
    return int(re.search(r"(\d+)$", text).group(1))


def trace_states(log):
    """Yield each state of a full counterexample trace as a dictionary."""
    state = None
    with open(log) as handle:
        for line in handle:
            line = line.strip()
            if line.endswith("fired."):
                if state is not None:
                    yield state
                state = {}
            elif state is not None and ":" in line and not line.startswith("-"):
                name, _, text = line.partition(":")
                state[name] = text
            elif line.startswith("End of the error trace"):
                break
    if state is not None:
        yield state


def clock_events(log):
    """Events of every clock in a trace, in order.

    A state belongs to the clock that its rule ran in. The last state of a
    failed check is the one the failing rule left half done.
    """
    clocks = []
    cycle = None
    for state in trace_states(log):
        now = value(state.get("trace_cycle", "Undefined"))
        if now is None:
            sys.exit("%s: trace has no clock count (model run without TRACE)" % log)
        if cycle is None:
            cycle = now
            continue
        event = {"cycle": cycle}
        for name in ("dispatch_tag", "dispatch_position", "dispatch_targets",
                     "dispatch_credited", "dispatch_mask", "give_back_tag",
                     "give_back_credits", "return_tag", "return_target",
                     "return_interval", "return_parked", "retire_tag",
                     "retire_target", "retire_parked"):
            event[name] = value(state.get("trace_" + name, "Undefined"))
        event["active"] = [value(text) for name, text in sorted(state.items())
                           if name.startswith("active[")]
        clocks.append(event)
        cycle = now
    return clocks


def trace_rules(log):
    """Stimulus of every clock of a trace, read from the rules that fired."""
    rules = []
    with open(log) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("Rule \"clock") and line.endswith("fired."):
                parameters = dict((name, value(text)) for name, text in
                                  re.findall(r"(\w+): (\w+)", line))
                rules.append(parameters)
            elif line.startswith("End of the error trace"):
                break
    return rules


def stimulus_lines(rules):
    """Dispatch and return lines, with each quad's beat intervals filled in."""
    lines = []
    open_quads = {}
    for cycle, rule in enumerate(rules):
        if "dt" in rule:
            quad = {"cycle": cycle, "pos": rule["dp"], "tag": rule["dt"],
                    "targets": rule["dn"], "mask": rule.get("dm"), "intervals": [],
                    "returned": 0}
            open_quads[rule["dt"]] = quad
            lines.append(quad)
        if "rt" in rule:
            quad = open_quads[rule["rt"]]
            quad["intervals"].append(rule["rk"])
            target = quad["returned"]
            quad["returned"] += 1
            lines.append({"cycle": cycle, "return": True, "tag": rule["rt"],
                          "target": target, "last": int(target == quad["targets"] - 1),
                          "interval": rule["rk"]})
    text = []
    for line in lines:
        if line.get("return"):
            text.append("cycle %d return lane 0 tag %d target %d last %d interval %d"
                        % (line["cycle"], line["tag"], line["target"], line["last"],
                           line["interval"]))
        else:
            text.append("cycle %d dispatch lane 0 pos %d tag %d targets %d intervals %s%s"
                        % (line["cycle"], line["pos"], line["tag"], line["targets"],
                           " ".join(str(i) for i in line["intervals"]),
                           "" if line["mask"] is None
                           else " mask 0x%04x" % port_mask(line["mask"])))
    return text


def complete_quads(rules):
    """Return the beats still out at the end of a trace, interval 1, at the first legal clocks."""
    free = 0
    open_quads = []
    for cycle, rule in enumerate(rules):
        if "rt" in rule:
            free = cycle + rule["rk"]
            for quad in open_quads:
                if quad["tag"] == rule["rt"] and quad["left"] > 0:
                    quad["left"] -= 1
                    break
        if "dt" in rule:
            open_quads.append({"tag": rule["dt"], "left": rule["dn"]})
    cycle = max(free, len(rules))
    for quad in open_quads:
        while quad["left"] > 0:
            while cycle % FRAME + 1 > FRAME - RESERVED:
                cycle += 1
            rules.extend({} for _ in range(cycle - len(rules)))
            rules.append({"rt": quad["tag"], "rk": 1})
            quad["left"] -= 1
            cycle += 1
    return rules


def port_mask(model_mask):
    """Port sample mask of a model mask: model sample i is pixel i at 1x."""
    return sum(1 << (4 * i) for i in range(REPLAY_SAMPLES) if model_mask >> i & 1)


def model_mask(text):
    """Model mask of a port mask at 1x, or None if the mask has other samples."""
    mask = int(text, 16) if text is not None else FULL_MASK
    if mask & ~FULL_MASK or mask == 0:
        return None
    return sum(1 << i for i in range(REPLAY_SAMPLES) if mask >> (4 * i) & 1)


def retire_lines(clocks):
    text = []
    for event in clocks:
        if event["give_back_tag"] is not None:
            text.append("cycle %d giveback lane 0 tag %d credits %d"
                        % (event["cycle"], event["give_back_tag"], event["give_back_credits"]))
        if event["retire_tag"] is not None:
            text.append("cycle %d retire lane 0 tag %d target %d from %s"
                        % (event["cycle"], event["retire_tag"], event["retire_target"],
                           "parking" if event["retire_parked"] else "direct"))
    return text


def read_case(path):
    header, stimulus, expected = [], [], []
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            words = line.split()
            if not words or line.startswith("#"):
                if not stimulus:
                    header.append(line)
                continue
            if words[0] != "cycle" or len(words) < 3:
                sys.exit("%s: unparsed line: %s" % (path, line))
            if words[2] in ("dispatch", "return"):
                stimulus.append(line)
            elif words[2] in ("retire", "giveback"):
                expected.append(line)
            else:
                sys.exit("%s: unknown event: %s" % (path, line))
    return header, stimulus, expected


def fields(line):
    words = line.split()
    result = {"cycle": int(words[1]), "kind": words[2]}
    index = 3
    while index < len(words):
        name = words[index]
        if name == "intervals":
            result[name] = []
            index += 1
            while index < len(words) and words[index].isdigit():
                result[name].append(int(words[index]))
                index += 1
            continue
        result[name] = words[index + 1]
        index += 2
    return result


def expand(path):
    """Model source with each "-- include FILE" line replaced by that file of the same folder."""
    folder = os.path.dirname(os.path.abspath(path))
    lines = []
    with open(path) as handle:
        for line in handle:
            match = re.match(r"-- include (\S+)$", line.strip())
            if match:
                with open(os.path.join(folder, match.group(1))) as part:
                    lines.append(part.read())
            else:
                lines.append(line)
    return "".join(lines)


def replay_model(stimulus, work, overrides):
    """Write the model variant that follows the stimulus."""
    events = [fields(line) for line in stimulus]
    last_cycle = max(event["cycle"] for event in events)
    dispatches, returns = {}, {}
    for event in events:
        if event["kind"] == "dispatch":
            if event["cycle"] in dispatches:
                sys.exit("two dispatches in cycle %d" % event["cycle"])
            dispatches[event["cycle"]] = event
        else:
            if event["cycle"] in returns:
                sys.exit("two returns in cycle %d" % event["cycle"])
            returns[event["cycle"]] = event

    def body(name, params, table, test):
        lines = ["function %s(%s): boolean;" % (name, params), "begin"]
        for cycle in sorted(table):
            lines.append("  if c = %d then return %s; end;" % (cycle, test(table[cycle])))
        return lines

    code = []
    for event in dispatches.values():
        event["model_mask"] = model_mask(event.get("mask"))
        if event["model_mask"] is None:
            sys.exit("cycle %d: mask %s is not a mask of pixels at 1x"
                     % (event["cycle"], event.get("mask")))
    code += body("replay_dispatch",
                 "c: 0 .. TRACE_CYCLES; p: position_t; t: tag_t; n: width_t; m: mask_t",
                 dispatches,
                 lambda e: "p = %s & t = %s & n = %s & m = %d"
                 % (e["pos"], e["tag"], e["targets"], e["model_mask"]))
    code += ["  return false;", "end;", ""]
    code += body("replay_return", "c: 0 .. TRACE_CYCLES; t: tag_t; k: interval_t",
                 returns, lambda e: "t = %s & k = %s" % (e["tag"], e["interval"]))
    code += ["  return false;", "end;", ""]
    code += body("replay_no_dispatch", "c: 0 .. TRACE_CYCLES", dispatches, lambda e: "false")
    code += ["  return true;", "end;", ""]
    code += body("replay_no_return", "c: 0 .. TRACE_CYCLES", returns, lambda e: "false")
    code += ["  return true;", "end;", ""]

    source = expand(MODEL)
    start = source.index("function replay_dispatch(")
    end = source.index("function allow_dispatch(")
    source = source[:start] + "\n".join(code) + "\n" + source[end:]
    tags = max([3] + [int(e["tag"]) + 1 for e in events])
    positions = max([2] + [int(e["pos"]) + 1 for e in events if e["kind"] == "dispatch"])
    settings = {"TAGS": str(tags), "POSITIONS": str(positions), "CREDITS": str(max(2, tags)),
                "SAMPLES": str(REPLAY_SAMPLES), "MASKS": str(1 << REPLAY_SAMPLES),
                "WINDOW": str(REPLAY_WINDOW)}
    settings.update(overrides)
    settings.update({"TRACE": "1", "REPLAY": "1", "DRAIN_CHECK": "0", "ABSTRACT_FRAME": "0",
                     "TRACE_CYCLES": str(last_cycle + DRAIN_CLOCKS)})
    for name, setting in settings.items():
        source, count = re.subn(r"(?m)^  %s: [^;]*;" % name, "  %s: %s;" % (name, setting),
                                source)
        if count != 1:
            sys.exit("model has no constant %s" % name)
    for name in ("position_t", "tag_t", "slot_t"):
        source = re.sub(r"(?m)^  %s: scalarset\((\w+)\);" % name,
                        r"  %s: 0 .. \1 - 1;" % name, source)
    source = re.sub(r"(?ms)^liveness .*?;\n", "", source)
    os.makedirs(work, exist_ok=True)
    path = os.path.join(work, "replay.m")
    with open(path, "w") as handle:
        handle.write(source)
    return path, events


class ReplayStopped(Exception):
    pass


def run_replay(stimulus, work, overrides):
    path, events = replay_model(stimulus, work, overrides)
    source = os.path.join(work, "replay.c")
    binary = os.path.join(work, "replay")
    log = os.path.join(work, "replay.log")
    subprocess.run(["rumur", "--quiet", "--threads", "1", "--counterexample-trace", "full",
                    path, "--output", source], check=True)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", binary, source, "-lpthread"], check=True)
    with open(log, "w") as handle:
        subprocess.run([binary], stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        text = handle.read()
    if 'invariant "replay ends" failed' not in text:
        failure = re.search(r"(Assertion failed.*|invariant .* failed|deadlock.*)", text)
        raise ReplayStopped("%s (see %s)"
                            % (failure.group(1) if failure else "no end reached", log))
    clocks = clock_events(log)
    if any(clocks[-1]["active"]):
        sys.exit("replay ends with quads still in flight (see %s)" % log)

    # check the stimulus against what the model took
    for event in events:
        clock = clocks[event["cycle"]]
        if event["kind"] == "return":
            last = int(event["last"])
            if int(event["target"]) != clock["return_target"]:
                sys.exit("cycle %d: return names target %s, model returns target %d"
                         % (event["cycle"], event["target"], clock["return_target"]))
            quad = [e for e in events if e["kind"] == "dispatch" and e["tag"] == event["tag"]
                    and e["cycle"] < event["cycle"]][-1]
            if last != int(clock["return_target"] == int(quad["targets"]) - 1):
                sys.exit("cycle %d: wrong last flag" % event["cycle"])
            if quad["intervals"][clock["return_target"]] != int(event["interval"]):
                sys.exit("cycle %d: interval differs from the dispatch line" % event["cycle"])
    return retire_lines(clocks), clocks


def main():
    parser = argparse.ArgumentParser(description="order unit case files")
    sub = parser.add_subparsers(dest="command", required=True)
    source = sub.add_parser("expand", help="model source with its included files")
    source.add_argument("model")
    convert = sub.add_parser("from-trace", help="case stimulus from a model trace")
    convert.add_argument("log")
    convert.add_argument("case")
    convert.add_argument("--header", required=True, help="file with the case's own comment")
    for name in ("expect", "check"):
        command = sub.add_parser(name)
        command.add_argument("case")
        command.add_argument("--work", required=True)
        command.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                             help="override a model constant")
        command.add_argument("--expect-failure", metavar="MESSAGE",
                             help="pass only if the replay stops on this check")
    options = parser.parse_args()

    if options.command == "expand":
        sys.stdout.write(expand(options.model))
        return

    if options.command == "from-trace":
        print("reading trace %s" % options.log)
        rules = trace_rules(options.log)
        traced = len(rules)
        stimulus = stimulus_lines(complete_quads(rules))
        if len(rules) > traced:
            print("added returns after cycle %d for beats still out" % (traced - 1))
        with open(options.header) as handle:
            header = handle.read().rstrip("\n")
        with open(options.case, "w") as handle:
            handle.write(header + "\n#\n" + FORMAT + "\n".join(stimulus) + "\n")
        print("wrote %d stimulus lines to %s" % (len(stimulus), options.case))
        return

    header, stimulus, expected = read_case(options.case)
    print("replaying %s (%d stimulus lines)" % (options.case, len(stimulus)))
    overrides = dict(setting.split("=", 1) for setting in options.set)
    try:
        retired, clocks = run_replay(stimulus, options.work, overrides)
    except ReplayStopped as stop:
        if options.expect_failure and options.expect_failure in str(stop):
            print("%s: stops as expected on: %s" % (options.case, options.expect_failure))
            return
        sys.exit("%s: replay stopped early: %s" % (options.case, stop))
    if options.expect_failure:
        sys.exit("%s: replay did not stop on: %s" % (options.case, options.expect_failure))

    # credits taken at each dispatch come from the model
    dispatched = []
    for line in stimulus:
        event = fields(line)
        if event["kind"] == "dispatch":
            clock = clocks[event["cycle"]]
            credits = clock["dispatch_targets"] if clock["dispatch_credited"] else 0
            if options.command == "check" and event.get("credits") != str(credits):
                sys.exit("%s: cycle %d dispatch takes %d credits in the model"
                         % (options.case, event["cycle"], credits))
            mask = re.search(r" mask (0x[0-9a-fA-F]+)", line)
            line = re.sub(r" mask 0x[0-9a-fA-F]+", "", line)
            line = re.sub(r" credits \d+$", "", line) + " credits %d" % credits
            if mask:
                line += " mask " + mask.group(1)
        dispatched.append(line)

    if options.command == "expect":
        with open(options.case, "w") as handle:
            handle.write("\n".join(header) + "\n" + "\n".join(dispatched) + "\n"
                         + "\n".join(retired) + "\n")
        print("wrote %d retire lines" % len(retired))
        return
    if retired != expected:
        for line in retired:
            if line not in expected:
                print("model only: %s" % line)
        for line in expected:
            if line not in retired:
                print("case only:  %s" % line)
        if sorted(retired) == sorted(expected):
            print("same retire lines in another order")
        sys.exit("%s: FAILED" % options.case)
    print("%s: %d retire lines match the model" % (options.case, len(retired)))


if __name__ == "__main__":
    main()
