# =============================================================================
# nt_ref_ladder.py : preset search decisions of the sequencer
# =============================================================================

from dataclasses import dataclass

from nt_ref import next_preset

COUNT_MAX = 255
STREAK_MAX = 15


@dataclass
class PresetSearch:
    """Recovery decisions of the sequencer with the preset search.

    The model steps by decision, not by cycle: each call is one decision of
    the sequencer, and the counts are those of SEQ_STATUS after it.
    """

    max_rollback: int = 4
    search_tries: int = 1
    search_en: bool = True
    preset_flag: bool = True
    preset_index: int = 0
    found: bool = False
    enabled: bool = True
    tries: int = 0
    streak: int = 0
    rollbacks: int = 0
    fallbacks: int = 0
    timeouts: int = 0
    loads: int = 0

    @property
    def active(self):
        return (self.enabled and self.search_en and self.preset_flag
                and not self.found)

    # -------------------------------------------------------------------------
    # Decisions
    # -------------------------------------------------------------------------
    def cdr_timeout(self):
        """CDR acquisition timeout, a try; returns the decision taken."""
        self.timeouts = min(self.timeouts + 1, COUNT_MAX)
        return self.rollback()

    def stage_timeout(self):
        """STAGE0 or STAGE1 timeout, a try."""
        self.timeouts = min(self.timeouts + 1, COUNT_MAX)
        return self.rollback()

    def rollback(self, attempt=True):
        """Rollback of any cause; attempt is false after a loss of signal.

        Returns restore, load, fallback, or fallback and load.
        """
        if self.streak >= self.max_rollback:
            self.fallbacks = min(self.fallbacks + 1, COUNT_MAX)
            self.streak = 0
            if self.active:
                self._load()
                return "fallback and load"
            return "fallback"
        if self.active and attempt and self.tries + 1 >= max(self.search_tries, 1):
            self._load()
            return "load"
        self.rollbacks = min(self.rollbacks + 1, COUNT_MAX)
        self.streak = min(self.streak + 1, STREAK_MAX)
        if self.active and attempt:
            self.tries += 1
        return "restore"

    def _load(self):
        self.tries = 0
        self.streak = 0
        self.loads += 1
        self.preset_index = next_preset(self.preset_index)

    # -------------------------------------------------------------------------
    # Host and lane events
    # -------------------------------------------------------------------------
    def host_commit(self):
        self.preset_flag = False
        self.tries = 0

    def settle(self):
        """The lane settled in TRACK: the streak clears and the search ends."""
        self.streak = 0
        self.found = True
        self.tries = 0

    def restart(self):
        """CMD.SEQ_RESTART or a rise of CTRL.SEQ_EN."""
        self.found = False
        self.tries = 0
        self.streak = 0

    def status(self, state=0):
        """SEQ_STATUS word with the sequencer in a given state code."""
        search = int(self.active and state != 0)
        return (state | self.preset_index << 4 | search << 6
                | int(self.preset_flag) << 7 | self.rollbacks << 8
                | self.fallbacks << 16 | self.timeouts << 24)
