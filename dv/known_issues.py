"""Known issues list, read by the test summary and the coverage report."""

import re
from pathlib import Path

COVER_PREFIX = "cover:"


class KnownTest:
    """A failing test: the error message that it is allowed to fail with, and the reason."""

    def __init__(self, message, reason):
        self.message = message
        self.reason = reason


class KnownIssues:
    """Failing tests and missed cover points, each mapped to its reason."""

    def __init__(self, path):
        self.path = Path(path)
        self.exists = self.path.is_file()
        self.tests = {}
        self.cover_points = {}
        self.test_problems = []
        self.cover_problems = []
        if self.exists:
            self._read()

    def _read(self):
        for number, line in enumerate(self.path.read_text().splitlines(), 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            where = f"{self.path}:{number}"

            # Sort the line by its name
            if parts[0].startswith(COVER_PREFIX):
                if len(parts) < 2:
                    self.cover_problems.append(f"{where}: a known cover point needs a reason")
                    continue
                self.cover_points[parts[0][len(COVER_PREFIX):]] = parts[1]
            else:
                test = self._read_test(parts, where)
                if test:
                    self.tests[parts[0]] = test

    def _read_test(self, parts, where):
        # Split the rest into /MESSAGE/ and the reason
        rest = parts[1] if len(parts) > 1 else ""
        end = rest.find("/  ", 1)
        if not rest.startswith("/") or end < 0:
            self.test_problems.append(
                f"{where}: a known failing test needs its name, its error message between slashes"
                " and a reason, each after two spaces")
            return None
        pattern = rest[1:end]
        reason = rest[end + 1:].strip()

        # Refuse a message that would excuse an empty report, the empty one included
        try:
            message = re.compile(pattern)
        except re.error as error:
            self.test_problems.append(f"{where}: the error message of {parts[0]} is no regular expression: {error}")
            return None
        if message.fullmatch(""):
            self.test_problems.append(f"{where}: the error message of {parts[0]} matches an empty message")
            return None
        return KnownTest(message, reason)

    @property
    def problems(self):
        return self.test_problems + self.cover_problems
