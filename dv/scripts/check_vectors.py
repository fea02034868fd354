#!/usr/bin/env python3
"""Runs the onnxruntime, sampler, attention and ROI checks on one folder of model vectors."""

import argparse
import os
import sys

# the checks are imported from beside this file, and no bytecode is left in the source tree
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_attention  # noqa: E402
import check_roi  # noqa: E402
import check_sampler  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    arguments = parser.parse_args()

    passed = failed = 0

    # the model's own checks, one PASS or FAIL line each, written by the vector program
    checks = os.path.join(arguments.folder, "checks.txt")
    if not os.path.exists(checks):
        print("FAIL model checks: no %s" % checks)
        failed += 1
    else:
        with open(checks) as lines:
            for line in lines:
                if line.startswith("PASS "):
                    passed += 1
                elif line.startswith("FAIL "):
                    failed += 1
                elif line.strip():
                    print("FAIL model checks: unparsed line %r" % line.strip())
                    failed += 1

    try:
        import check_onnx
    except ImportError as error:
        print("FAIL onnx: cannot import %s" % error.name)
        failed += 1
    else:
        onnx_passed, onnx_failed = check_onnx.check_folder(arguments.folder)
        passed += onnx_passed
        failed += onnx_failed

    if check_sampler.check_table(os.path.join(arguments.folder, "samples.npy")):
        passed += 1
    else:
        failed += 1
    attention_passed, attention_failed = check_attention.check_folder(arguments.folder)
    passed += attention_passed
    failed += attention_failed
    roi_passed, roi_failed = check_roi.check_folder(arguments.folder)
    passed += roi_passed
    failed += roi_failed
    print("refmodel: %d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
