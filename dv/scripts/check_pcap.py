#!/usr/bin/env python3
# =============================================================================
# check_pcap.py : tshark decode of egress PTP captures
# =============================================================================
"""Decode a capture of egress PTP frames with tshark and hold every frame to
the side file of expected values (CAPTURE.exp) that the testbench writes.

Side file columns: frame port msg_type sequence action expected_correction
seen_correction fcs udp. Corrections are full correctionField values in units
of 2^-16 ns. fcs is 1 for a good and 2 for an inverted FCS. udp is 0 for no
UDP, 1 for a valid checksum and 2 for a zero checksum.
"""

import argparse
import shutil
import subprocess
import sys

ACTION_FORWARD = 0
ACTION_CORRECT = 1

FCS_STATUS = {1: "1", 2: "0"}
UDP_STATUS_GOOD = "1"
UDP_STATUS_NOT_PRESENT = "3"

FIELDS = [
    "frame.number",
    "eth.fcs.status",
    "ptp.v2.messagetype",
    "ptp.v2.sequenceid",
    "ptp.v2.correction.ns",
    "ptp.v2.correction.subns",
    "udp.checksum",
    "udp.checksum.status",
]

PREFERENCES = [
    "eth.fcs:Always",
    "eth.check_fcs:TRUE",
    "udp.check_checksum:TRUE",
]


def read_expected(path):
    rows = []
    with open(path) as file:
        for number, line in enumerate(file, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            if len(words) != 9:
                raise ValueError(f"{path}:{number}: expected 9 columns, found {len(words)}")
            rows.append([int(word) for word in words])
    return rows


def run_tshark(tshark, capture):
    command = [tshark, "-r", capture, "-n", "-T", "fields", "-E", "separator=,",
               "-E", "occurrence=f"]
    for preference in PREFERENCES:
        command += ["-o", preference]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed ({result.returncode}): {result.stderr.strip()}")
    return [line for line in result.stdout.splitlines() if line.strip()]


def decoded_correction(ns_text, subns_text):
    # tshark splits the field into floor(ns) and a non-negative fraction
    return int(ns_text) * 65536 + round(float(subns_text) * 65536)


def check(rows, lines, tolerance_ns):
    failures = []
    errors = []

    if len(lines) != len(rows):
        failures.append(f"tshark decoded {len(lines)} frames, side file has {len(rows)}")
        return failures, errors

    for row, line in zip(rows, lines):
        frame, port, msg_type, sequence, action, expected, seen, fcs, udp = row
        values = line.split(",")
        if len(values) != len(FIELDS):
            failures.append(f"frame {frame}: unparsed line '{line}'")
            continue
        number, fcs_status, t_type, t_sequence, ns, subns, udp_sum, udp_status = values
        label = f"frame {frame} port {port} type {msg_type} seq {sequence}"

        if number != str(frame):
            failures.append(f"{label}: tshark frame number {number}")
            continue

        if fcs_status != FCS_STATUS.get(fcs, "?"):
            failures.append(f"{label}: FCS status {fcs_status or 'missing'}, expected "
                            f"{'good' if fcs == 1 else 'bad'}")

        if action == ACTION_FORWARD:
            continue

        if not t_type or not ns or not subns or not t_sequence:
            failures.append(f"{label}: tshark did not decode the PTP header")
            continue
        if int(t_type, 0) != msg_type or int(t_sequence) != sequence:
            failures.append(f"{label}: tshark type {t_type} seq {t_sequence}")
            continue

        correction = decoded_correction(ns, subns)
        if correction != seen:
            failures.append(f"{label}: tshark correction {correction}, testbench decoded {seen}")

        if action == ACTION_CORRECT:
            error = (correction - expected) / 65536.0
            errors.append(error)
            if abs(error) > tolerance_ns:
                failures.append(f"{label}: correction error {error:.3f} ns")
        elif correction != expected:
            failures.append(f"{label}: correction {correction}, expected unchanged {expected}")

        if udp == 1 and udp_status != UDP_STATUS_GOOD:
            failures.append(f"{label}: UDP checksum status {udp_status or 'missing'}, expected good")
        if udp == 2 and (udp_status != UDP_STATUS_NOT_PRESENT or int(udp_sum or "1", 0) != 0):
            failures.append(f"{label}: UDP checksum {udp_sum} status {udp_status}, expected zero")

    return failures, errors


def main():
    parser = argparse.ArgumentParser(description="Check egress PTP frames with tshark")
    parser.add_argument("capture")
    parser.add_argument("--expect", help="side file, default CAPTURE.exp")
    parser.add_argument("--tolerance-ns", type=float, default=16.0)
    parser.add_argument("--mean-ns", type=float, default=4.0)
    parser.add_argument("--min-frames", type=int, default=1)
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if not tshark:
        print("check_pcap: FAIL tshark not found")
        return 1

    try:
        rows = read_expected(args.expect or args.capture + ".exp")
        lines = run_tshark(tshark, args.capture)
    except (OSError, ValueError, RuntimeError) as error:
        print(f"check_pcap: FAIL {error}")
        return 1

    if len(rows) < args.min_frames:
        print(f"check_pcap: FAIL {len(rows)} frames, at least {args.min_frames} required")
        return 1

    failures, errors = check(rows, lines, args.tolerance_ns)
    if errors:
        mean = sum(errors) / len(errors)
        worst = max(errors, key=abs)
        print(f"check_pcap: {len(errors)} corrected frames, worst {worst:.3f} ns, "
              f"mean {mean:.3f} ns")
        if abs(mean) > args.mean_ns:
            failures.append(f"mean correction error {mean:.3f} ns")

    for failure in failures[:50]:
        print(f"check_pcap: {failure}")
    if len(failures) > 50:
        print(f"check_pcap: {len(failures) - 50} more failures")

    verdict = "FAIL" if failures else "PASS"
    print(f"check_pcap: {verdict} {len(rows)} frames, {len(failures)} failures, {args.capture}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
