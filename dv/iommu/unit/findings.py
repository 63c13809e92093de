# ============================================================================
# findings.py : rule violations reported at the end of a test
# ============================================================================

from unit_common import CheckFailure

DEFERRED = "deferred findings:"


class Findings:
    """Violations of one rule are kept, and the test goes on checking every
    other rule. finish() fails the test with each rule's first case."""

    def __init__(self):
        self.kinds = {}

    def note(self, kind, message):
        self.kinds.setdefault(kind, []).append(message)

    def check(self, condition, kind, message):
        if not condition:
            self.note(kind, message)

    def finish(self):
        if not self.kinds:
            return
        parts = [f"[{kind}] {len(messages)} times, first: {messages[0]}" for kind, messages in self.kinds.items()]
        raise CheckFailure(f"{DEFERRED} " + "; ".join(parts))
