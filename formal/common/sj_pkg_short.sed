# Package edits for the short proof model: a two-stage lane, short queues and
# a 14-bit I/O byte count. Every unit sizes itself from these constants.
s/LaneLatency = 28;/LaneLatency = 2;/
s/EgressDepth = 80;/EgressDepth = 8;/
s/ChunkBufBeats = 64;/ChunkBufBeats = 8;/
s/EgressHeaderDepth = 16;/EgressHeaderDepth = 4;/
s/TweakQueueDepth = 8;/TweakQueueDepth = 4;/
s/FirstTweakDepth = 4;/FirstTweakDepth = 2;/
s/IoBytesW = 32;/IoBytesW = 14;/
