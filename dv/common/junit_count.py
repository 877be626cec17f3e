# =============================================================================
# junit_count.py
# Passed and failed counts from a pytest JUnit report
# =============================================================================

import sys
import xml.etree.ElementTree as ElementTree

try:
    cases = ElementTree.parse(sys.argv[1]).getroot().iter("testcase")
except (OSError, ElementTree.ParseError, IndexError) as error:
    print(f"unreadable test report: {error}", file=sys.stderr)
    print(0, 1)
    sys.exit(0)

passed = 0
failed = 0
for case in cases:
    if case.find("failure") is not None or case.find("error") is not None:
        failed += 1
    elif case.find("skipped") is not None:
        # xfail marks a listed known issue; a plain skip is a failure
        message = case.find("skipped").get("type", "")
        if "xfail" not in message:
            failed += 1
    else:
        passed += 1
if passed + failed == 0:
    failed = 1
print(passed, failed)
