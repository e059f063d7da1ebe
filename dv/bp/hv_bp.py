"""Floating-point layered belief propagation over whole frames."""

import numpy as np

STAGES = 12

# Single precision is plenty for the messages and several times faster for the logarithms
REAL = np.float32

# Known symbols (before the frame, or forced) carry this LLR, far beyond any message
KNOWN = REAL(1.0e3)

# phi(x) = -log(tanh(x / 2)) is its own inverse. Its argument is limited to [1e-6, 30], which
# limits a message to about 14.5 and keeps expm1 finite.
SMALLEST = REAL(1.0e-6)
LARGEST = REAL(30.0)


def phi(x):
    np.clip(x, SMALLEST, LARGEST, out=x)
    np.expm1(x, out=x)
    np.divide(REAL(2.0), x, out=x)
    return np.log1p(x, out=x)


class Decoder:
    """Sum-product with the decoder's schedule: stages of check slots 0..N-1 in order."""

    def __init__(self, code, length, shorten, stages=STAGES):
        self.code = code
        self.length = length
        self.stages = stages
        self.forced = code.forced(length, shorten)

        # An absent entry reads the known zero symbol and is never written back. Its magnitude and
        # message are also cleared, so that it has no edge at all rather than a very reliable one.
        self.present = None
        if not code.edge_present.all():
            self.present = code.edge_present.astype(REAL)[:, None]

        symbols = code.symbols
        known = length * symbols
        flat_forced = np.append(self.forced.ravel(), True)
        self.read = []
        self.write = []
        for x in range(length):
            slot = x - code.edge_delay
            index = np.where((slot >= 0) & code.edge_present, slot * symbols + code.edge_symbol, known)
            self.read.append(index)
            self.write.append(np.flatnonzero(~flat_forced[index]))

    def decode(self, llr):
        """llr: (F, N, Z) channel LLRs. Returns the hard decisions, shape (F, N, Z)."""
        frames = llr.shape[0]
        code = self.code
        edges = code.edge_delay.size
        checks = code.checks_per_slot

        # Symbols are rows and frames columns, so that every gather moves whole rows. One extra
        # row holds the known zero symbol that edges before the frame read.
        posterior = np.empty((self.length * code.symbols + 1, frames), dtype=REAL)
        posterior[:-1] = llr.reshape(frames, -1).T
        posterior[:-1][self.forced.ravel()] = KNOWN
        posterior[-1] = KNOWN
        messages = np.zeros((self.length, edges, frames), dtype=REAL)

        for _ in range(self.stages):
            for x in range(self.length):
                read = self.read[x]
                write = self.write[x]
                incoming = posterior[read] - messages[x]

                magnitude = phi(np.abs(incoming))
                if self.present is not None:
                    magnitude *= self.present
                magnitude = magnitude.reshape(checks, -1, frames)
                negative = (incoming < 0).reshape(checks, -1, frames)
                total = magnitude.sum(axis=1, keepdims=True)
                parity = np.logical_xor.reduce(negative, axis=1, keepdims=True)

                outgoing = phi(total - magnitude)
                outgoing *= REAL(1.0) - REAL(2.0) * (parity ^ negative)
                outgoing = outgoing.reshape(edges, frames)
                if self.present is not None:
                    outgoing *= self.present
                messages[x] = outgoing
                posterior[read[write]] = incoming[write] + outgoing[write]

        return (posterior[:-1].T < 0).reshape(llr.shape)
