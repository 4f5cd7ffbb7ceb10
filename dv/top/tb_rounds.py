from model.control import Status

REPEATS_MAX = 2  # repeats of one rolled-back round before firmware treats it as a worsening


class RepeatedRounds:
    """Firmware's count of polynomial rounds, in which a round that VERIFY rolled back is repeated from the
    bank that is active again, at most REPEATS_MAX times, before the rollback is taken as a real worsening."""

    def __init__(self, rounds, repeats_max=REPEATS_MAX):
        self.rounds = rounds
        self.repeats_max = repeats_max
        self.kept = 0
        self.repeats = 0
        self.rolled_back = []  # round number of every rolled-back attempt
        self.given_up = False

    @property
    def number(self):
        """Round that the next attempt runs, from 1."""
        return self.kept + 1

    @property
    def attempt(self):
        """Attempt at that round, from 1."""
        return self.repeats + 1

    def more(self):
        return self.kept < self.rounds and not self.given_up

    def record(self, status):
        assert status in (Status.OK, Status.ROLLED_BACK), f"round {self.number}: VERIFY {Status(status).name}"
        if status == Status.OK:
            self.kept += 1
            self.repeats = 0
            return
        self.rolled_back.append(self.number)
        if self.repeats < self.repeats_max:
            self.repeats += 1
        else:
            self.given_up = True

    def failure(self):
        """Error text when a round rolled back more often than the rule allows, else None."""
        if not self.given_up:
            return None
        return f"VERIFY rolled back round {self.number} {self.repeats_max + 1} times in a row"

    def text(self):
        return (f"{self.kept} of {self.rounds} rounds kept, rolled-back attempts of rounds {self.rolled_back}"
                if self.rolled_back else f"{self.kept} of {self.rounds} rounds kept, none rolled back")
