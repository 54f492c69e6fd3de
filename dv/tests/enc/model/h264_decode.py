# FFmpeg's H.264 decoder through PyAV, set to report errors

import av
import av.logging
import numpy as np

# Stop at the first damaged MB and keep the coded size
OPTIONS = {"err_detect": "crccheck+bitstream+buffer+explode", "flags2": "+ignorecrop"}


class DecodeError(AssertionError):
    pass


def _plane(plane):
    rows = np.frombuffer(bytes(plane), dtype=np.uint8).reshape(plane.height, plane.line_size)
    return rows[:, :plane.width]


def decode(units, crop=False):
    """Decode access units (bytes each) and return the (luma, interleaved chroma) planes of every frame"""
    av.logging.set_level(av.logging.WARNING)
    context = av.CodecContext.create("h264", "r")
    options = dict(OPTIONS)
    if crop:
        del options["flags2"]
    context.options = options
    context.thread_count = 1
    frames = []
    with av.logging.Capture(True) as logs:
        try:
            for unit in units:
                frames += context.decode(av.Packet(bytes(unit)))
            frames += context.decode(None)
        except av.error.FFmpegError as error:
            raise DecodeError(f"decoder stopped: {error}; log: {logs}") from error
    messages = [text for level, _, text in logs if level <= av.logging.WARNING]
    if messages:
        raise DecodeError(f"decoder reported: {messages}")
    planes = []
    for frame in frames:
        if frame.is_corrupt:
            raise DecodeError("decoder marked a frame corrupt")
        if frame.format.name != "yuv420p":
            raise DecodeError(f"unexpected decoder format {frame.format.name}")
        luma = _plane(frame.planes[0])
        chroma = np.empty((luma.shape[0] // 2, luma.shape[1]), dtype=np.uint8)
        chroma[:, 0::2] = _plane(frame.planes[1])
        chroma[:, 1::2] = _plane(frame.planes[2])
        planes.append((luma.copy(), chroma))
    return planes
