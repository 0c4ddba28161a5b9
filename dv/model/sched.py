WINDOW = 64


def owed_count(share, cycle_in_window):
    return -(-share * (cycle_in_window + 1) // WINDOW)


class Scheduler:
    def __init__(self, shares):
        self.shares = list(shares)
        self.charged = [0] * len(shares)
        self.spare = 0
        self.pointer = 0
        self.cycle = 0

    # fresh: woken threads that have dispatched nothing since their wake
    def pick(self, eligible, woken=(), fresh=()):
        k = self.cycle % WINDOW
        if k == 0:
            self.charged = [0] * len(self.shares)
            self.spare = WINDOW - sum(self.shares)
        n = len(self.shares)
        order = [(self.pointer + j) % n for j in range(n)]
        under = [t for t in range(n) if t in eligible and self.charged[t] < self.shares[t]]
        spent = sorted(t for t in woken if t in eligible and t not in under)
        if self.spare <= 0 and under:
            spent = []
        classes = [
            sorted(t for t in under if t in woken and t in fresh),
            [t for t in spent if t in fresh],
            sorted(t for t in under if t in woken),
            [t for t in order if t in eligible
             and self.charged[t] < owed_count(self.shares[t], k)],
            spent,
            [t for t in order if t in under],
            [t for t in order if t in eligible],
        ]
        self.cycle += 1
        for members in classes:
            if members:
                chosen = members[0]
                if self.charged[chosen] < self.shares[chosen]:
                    self.charged[chosen] += 1
                elif chosen in spent and under:
                    self.spare -= 1
                self.pointer = (chosen + 1) % n
                return chosen
        return None
