# ============================================================================
# home_shared.py : home node shared by several bridges
# ============================================================================

from collections import deque

from home import HELD, REQ_GRANT_FULL, REQ_GRANT_PART, RSPA_ERROR, RSPA_RETRY, HomeCore


class Prefixed:
    """Signal handles of one bridge in a wrapper that prefixes its ports."""

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix
        self._handles = {}

    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        handle = self._handles.get(name)
        if handle is None:
            handle = self._handles[name] = getattr(self._dut, self._prefix + name)
        return handle


# ============================================================================
# Home node
# ============================================================================

class SharedHome(HomeCore):
    """Home node, memory and directory behind several bridges.

    A grant request for a line that another bridge holds waits in the line's
    queue, and the holder is snooped first. Test actions per bridge and line
    are error, retry and hold (grant withheld until release).
    """

    def __init__(self, links, config, seed, merge_en, log):
        super().__init__(links, config, seed, merge_en, log)
        self.stats.update(peer_waits=0, resource_retries=0, random_retries=0, injected_retries=0)
        self.retry_log = []
        self.cancel_log = []
        self.faults = {}
        self.error_delay = (2, 6)

    def reset(self):
        super().reset()
        self.owed_queue = deque()

    # Test controls
    def inject(self, link, addr, action):
        self.faults.setdefault((link.index, addr), deque()).append(action)

    def release(self):
        """Send every withheld grant now."""
        self._release_grants()

    def holding(self):
        return self._holding_grants()

    def granted_to(self, addr):
        state = self.lines.get(addr)
        if state is None or state.grant is None or state.grant.state != "granted":
            return None
        return state.grant.link if state.grant.sent_cycle is not None else None

    # ========================================================================
    # Cycle
    # ========================================================================

    def _turns(self, cycle):
        # Bridges take turns at going first, so neither wins every tie on a line
        return self.links if cycle % 2 else self.links[::-1]

    def _process_lanes(self, order):
        for link in order:
            self._take_rsps(link)
        for link in order:
            self._take_dato(link)
        for link in order:
            self._take_reqw(link)
        for link in order:
            self._take_reqr(link)

    def _after_snoop(self, snoop, state):
        super()._after_snoop(snoop, state)
        self._serve_line(snoop.addr, state)

    # ========================================================================
    # REQ.W
    # ========================================================================

    def _take_reqw(self, link):
        inbox = link.inbox["reqw"]
        while inbox:
            msg = inbox.popleft()
            self._owe_credit(link, "reqw")
            state = self.line(msg["addr"])
            if msg["op"] in (REQ_GRANT_FULL, REQ_GRANT_PART):
                self._accept_request(link, msg, state)
            else:
                self._other_request(link, msg, state)

    def _cancelled(self, link, addr, tag):
        self.cancel_log.append((self.now, link.index, addr, tag))
        drop = getattr(link.ref, "drop", None)
        if drop is not None:
            drop(addr, "CANCEL", self.now)

    def _accept_request(self, link, msg, state):
        addr, tag = msg["addr"], msg["tag"]
        self.request_log.append(self._entry(link, addr, tag, msg["credited"]))
        self._check_request(link, msg)

        # Rule 1 from the home's side, a re-request is legal only behind its own open snoop
        grant = state.grant
        if grant is not None and grant.link is link and (state.snoop is None or state.snoop.link is not link):
            self.fail(f"{link.label}second request for line 0x{addr:x} (tag {tag:#x}) while tag "
                      f"{grant.tag:#x} is {grant.state}")
        if any(waiter is link for waiter, _ in state.waiting):
            self.fail(f"{link.label}two requests for line 0x{addr:x} waiting at once")
        if state.grant is not None and state.grant.link is not link:
            self.stats["peer_waits"] += 1
        state.waiting.append((link, msg))
        self._serve_line(addr, state)

    def _grant_request(self, link, msg, state):
        """Answer a request for a free line: grant, retry or error."""
        addr, tag = msg["addr"], msg["tag"]
        limit = self.cfg.grant_resources
        action = None
        if msg["credited"]:
            self._unreserve(f"{link.label}credited request")
        else:
            queue = self.faults.get((link.index, addr))
            action = queue.popleft() if queue else None
            if action == "error":
                drop = getattr(link.ref, "drop", None)
                if drop is not None:
                    drop(addr, "ERROR", self.now)
                self._send(link, "rspa", self.latency(self.error_delay), ("rspa", RSPA_ERROR, tag))
                return
            if action == "retry":
                self._retry(link, addr, tag, "injected")
                return
            if limit and (self.owed_queue or len(self.live_grants) + self.reserved >= limit):
                self._retry(link, addr, tag, "resource")
                return
            if self.rng.random() < self.cfg.retry_rate:
                self._retry(link, addr, tag, "random")
                return
        grant = self._new_grant(link, msg, state)
        delay = HELD if not msg["credited"] and action == "hold" else self.cfg.slow_lines.get(addr)
        self._queue_grant(self._grant_ready(delay), addr, grant)

    def _retry(self, link, addr, tag, why):
        self.stats["retries"] += 1
        self.stats[why + "_retries"] += 1
        self.retry_log.append((self.now, link.index, addr, tag, why))
        if self.cfg.grant_resources:
            # The credit grant is owed once the RETRY has left, so it can never pass it
            def owe():
                self.owed_queue.append(link)
        else:
            def owe():
                self._grant_credit(link, self.latency(self.cfg.credit_grant_delay))

        self._send(link, "rspa", self.latency(self.cfg.retry_latency), ("rspa", RSPA_RETRY, tag), owe)

    def _reclaim(self):
        limit = self.cfg.grant_resources
        while self.owed_queue and len(self.live_grants) + self.reserved < limit:
            self.reserved += 1
            self._grant_credit(self.owed_queue.popleft(), 0)
        if self.owed_queue:
            self._reclaim_line([(addr, state) for addr, state in self._granted_lines()
                                if not state.grant.released_wait])

    # ========================================================================
    # Line service
    # ========================================================================

    def _serve_line(self, addr, state):
        super()._serve_line(addr, state)
        grant = state.grant
        if grant is not None and grant.state == "granted":
            # A grant request of another bridge snoops the owner first
            if not state.reads and self._may_snoop(grant, state) and any(
                    waiter is not grant.link for waiter, _ in state.waiting):
                self._snoop(addr, grant, "peer")
            return
        while state.waiting and state.grant is None and state.snoop is None:
            link, msg = state.waiting.popleft()
            self._grant_request(link, msg, state)

    # ========================================================================
    # REQ.R
    # ========================================================================

    def _retry_read(self, link, addr, tag):
        self._retry(link, addr, tag, "random")

    def _read_entry(self, link, addr, tag, state):
        owner = state.grant.link.index if state.grant is not None else None
        return (self.now, link.index, addr, tag, owner)

    # ========================================================================
    # End of test
    # ========================================================================

    def _owed_credit_grants(self):
        return len(self.owed_queue)

    def final_check(self):
        super().final_check()
        for link in self.links:
            if link.crd_tokens:
                self.fail(f"end: {link} holds {link.crd_tokens} credit grants neither used nor returned")
