# Simulator reports in a log

import re

# Report of $error, $fatal or a failed assertion, closed by its time line
REPORT = re.compile(r"^(ERROR|FATAL): (\S+:\d+): (.*)$")
REPORT_START = re.compile(r"^(ERROR|FATAL):")
TIME_LINE = re.compile(r"^ +Time: \d+  Scope: \S+$")

# Fault that stops the run, such as a null handle, without a time line.
# It goes to standard error, so in a log it can follow other output on the
# same line.
FAULT = re.compile(r"(\S+:\d+): error: (.*)$")


class Report:
    """One error or fatal report: its kind, source line, message and log lines."""

    def __init__(self, kind, source, message, first, last):
        self.kind = kind
        self.source = source
        self.message = message
        self.first = first
        self.last = last

    @property
    def error(self):
        return self.kind in ("error", "fault")


def read_reports(lines):
    """Return the error and fatal reports of the simulator in a log, and the problems met reading it."""
    reports = []
    problems = []
    index = 0
    while index < len(lines):
        header = REPORT.match(lines[index])
        if not header:
            if REPORT_START.match(lines[index]):
                problems.append(f"line {index + 1}: report without its source line")
            fault = FAULT.search(lines[index])
            if fault:
                reports.append(Report("fault", fault.group(1), fault.group(2), index + 1, index + 1))
            index += 1
            continue

        # Take the message up to the time line, as a message can hold line breaks
        kind = header.group(1).lower()
        text = [header.group(3)]
        end = index + 1
        while end < len(lines) and not TIME_LINE.match(lines[end]) and not REPORT.match(lines[end]):
            text.append(lines[end])
            end += 1
        if end == len(lines) or not TIME_LINE.match(lines[end]):
            problems.append(f"line {index + 1}: {kind} report without its time line")
            end -= 1
        reports.append(Report(kind, header.group(2), "\n".join(text), index + 1, end + 1))
        index = end + 1
    return reports, problems
