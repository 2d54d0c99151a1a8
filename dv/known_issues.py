"""Known issues list, read by the test summary and the coverage report."""

from pathlib import Path

COVER_PREFIX = "cover:"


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

            # Sort the line by its name
            if parts[0].startswith(COVER_PREFIX):
                if len(parts) < 2:
                    self.cover_problems.append(
                        f"{self.path}:{number}: a known cover point needs a reason")
                    continue
                self.cover_points[parts[0][len(COVER_PREFIX):]] = parts[1]
            else:
                if len(parts) < 2:
                    self.test_problems.append(
                        f"{self.path}:{number}: a known issue needs a name and a reason")
                    continue
                self.tests[parts[0]] = parts[1]

    @property
    def problems(self):
        return self.test_problems + self.cover_problems
