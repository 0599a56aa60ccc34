#include "vp_model.h"

static const uint8_t ptp_mcast[6] = {0x01, 0x1B, 0x19, 0x00, 0x00, 0x00};

static void put_be(uint8_t *p, uint64_t value, int octets)
{
  for (int i = octets - 1; i >= 0; i--) {
    p[i] = (uint8_t)value;
    value >>= 8;
  }
}

static uint64_t get_be(const uint8_t *p, int octets)
{
  uint64_t value = 0;

  for (int i = 0; i < octets; i++) {
    value = (value << 8) | p[i];
  }
  return value;
}

int vp_msg_min_length(int type)
{
  switch (type) {
    case VP_MSG_DELAY_RESP:
      return VP_LEN_DELAY_RESP;
    case VP_MSG_ANNOUNCE:
      return VP_LEN_ANNOUNCE;
    default:
      return VP_LEN_SYNC;
  }
}

static int has_timestamp(int type)
{
  return type == VP_MSG_SYNC || type == VP_MSG_DELAY_REQ || type == VP_MSG_FOLLOW_UP ||
         type == VP_MSG_DELAY_RESP || type == VP_MSG_ANNOUNCE;
}

void vp_msg_init(vp_msg_t *msg, int type, const vp_codec_cfg_t *cfg)
{
  memset(msg, 0, sizeof(*msg));
  memcpy(msg->dst, ptp_mcast, 6);
  memcpy(msg->src, cfg->mac, 6);
  msg->ethertype = VP_ETHERTYPE_PTP;
  msg->type = (uint8_t)type;
  msg->version = VP_PTP_VERSION_BYTE;
  msg->domain = cfg->domain;
  msg->clock_id = cfg->clock_id;
  msg->port = cfg->port;
  msg->tlv_org = cfg->tlv_org;
  msg->tlv_subtype = cfg->tlv_subtype;

  switch (type) {
    case VP_MSG_SYNC:
      msg->length = VP_LEN_SYNC;
      msg->flags = VP_FLAG_TWO_STEP;
      msg->control = 0;
      break;
    case VP_MSG_DELAY_REQ:
      msg->length = VP_LEN_DELAY_REQ;
      msg->control = 1;
      msg->log_interval = 0x7F;
      break;
    case VP_MSG_FOLLOW_UP:
      msg->length = VP_LEN_FOLLOW_UP;
      msg->control = 2;
      break;
    case VP_MSG_DELAY_RESP:
      msg->length = VP_LEN_DELAY_RESP;
      msg->control = 3;
      break;
    case VP_MSG_ANNOUNCE:
      msg->length = VP_LEN_ANNOUNCE;
      msg->control = 5;
      msg->gm_id = cfg->clock_id;
      break;
    default:
      msg->length = VP_LEN_SIGNALING;
      msg->control = 5;
      msg->target_clock_id = ~0ull;
      msg->target_port = 0xFFFF;
      msg->has_cal = 1;
      break;
  }
}

size_t vp_msg_encode(const vp_msg_t *msg, uint8_t *frame)
{
  uint8_t *ptp = frame + VP_ETH_HDR_LEN;
  uint8_t *tlv = ptp + VP_BODY_TLV;

  memset(frame, 0, VP_ETH_HDR_LEN + msg->length);
  memcpy(frame, msg->dst, 6);
  memcpy(frame + 6, msg->src, 6);
  put_be(frame + 12, msg->ethertype, 2);

  // header
  ptp[VP_HDR_TYPE] = (uint8_t)((msg->major_sdo << 4) | (msg->type & 0xF));
  ptp[VP_HDR_VERSION] = msg->version;
  put_be(ptp + VP_HDR_LENGTH, msg->length, 2);
  ptp[VP_HDR_DOMAIN] = msg->domain;
  ptp[VP_HDR_MINOR_SDO] = msg->minor_sdo;
  put_be(ptp + VP_HDR_FLAGS, msg->flags, 2);
  put_be(ptp + VP_HDR_CORRECTION, (uint64_t)msg->correction, 8);
  put_be(ptp + VP_HDR_TYPE_SPECIFIC, msg->type_specific, 4);
  put_be(ptp + VP_HDR_SOURCE_PORT, msg->clock_id, 8);
  put_be(ptp + VP_HDR_SOURCE_PORT + 8, msg->port, 2);
  put_be(ptp + VP_HDR_SEQUENCE, msg->seq, 2);
  ptp[VP_HDR_CONTROL] = msg->control;
  ptp[VP_HDR_LOG_INTERVAL] = msg->log_interval;

  // body
  if (msg->type == VP_MSG_SIGNALING) {
    put_be(ptp + VP_BODY_TARGET_PORT, msg->target_clock_id, 8);
    put_be(ptp + VP_BODY_TARGET_PORT + 8, msg->target_port, 2);
    if (msg->has_cal && msg->length >= VP_LEN_SIGNALING) {
      put_be(tlv + VP_TLV_TYPE, VP_TLV_ORG_EXT, 2);
      put_be(tlv + VP_TLV_LENGTH, VP_TLV_LENGTH_FIELD, 2);
      put_be(tlv + VP_TLV_ORG_ID, msg->tlv_org, 3);
      put_be(tlv + VP_TLV_SUBTYPE, msg->tlv_subtype, 3);
      tlv[VP_TLV_EPOCH] = msg->tlv_epoch;
      tlv[VP_TLV_FLAGS] = msg->tlv_flags;
      tlv[VP_TLV_SLIDE] = msg->tlv_slide;
      put_be(tlv + VP_TLV_TX_DELAY, msg->tlv_tx_delay, 4);
      put_be(tlv + VP_TLV_RX_DELAY, msg->tlv_rx_delay, 4);
      put_be(tlv + VP_TLV_TRIM, (uint32_t)msg->tlv_trim, 4);
    }
    return VP_ETH_HDR_LEN + msg->length;
  }

  put_be(ptp + VP_BODY_TIMESTAMP, msg->ts_sec, 6);
  put_be(ptp + VP_BODY_TIMESTAMP + 6, msg->ts_ns, 4);
  if (msg->type == VP_MSG_DELAY_RESP) {
    put_be(ptp + VP_BODY_REQ_PORT, msg->target_clock_id, 8);
    put_be(ptp + VP_BODY_REQ_PORT + 8, msg->target_port, 2);
  }
  if (msg->type == VP_MSG_ANNOUNCE) {
    put_be(ptp + VP_ANN_UTC_OFFSET, msg->utc_offset, 2);
    ptp[VP_ANN_PRIORITY1] = msg->priority1;
    ptp[VP_ANN_QUALITY] = msg->clock_class;
    ptp[VP_ANN_QUALITY + 1] = msg->clock_accuracy;
    put_be(ptp + VP_ANN_QUALITY + 2, msg->variance, 2);
    ptp[VP_ANN_PRIORITY2] = msg->priority2;
    put_be(ptp + VP_ANN_GM_IDENTITY, msg->gm_id, 8);
    put_be(ptp + VP_ANN_STEPS_REMOVED, msg->steps_removed, 2);
    ptp[VP_ANN_TIME_SOURCE] = msg->time_source;
  }
  return VP_ETH_HDR_LEN + msg->length;
}

// walks the tlv chain; returns 0 when it is broken
static int walk_tlvs(const uint8_t *ptp, int length, const vp_codec_cfg_t *cfg, vp_msg_t *msg)
{
  int pos = VP_BODY_TLV;

  while (pos < length) {
    const uint8_t *tlv = ptp + pos;
    int value_len;
    int is_cal;

    if (pos + 4 > length) {
      return 0;
    }
    value_len = (int)get_be(tlv + VP_TLV_LENGTH, 2);
    if ((value_len & 1) || pos + 4 + value_len > length) {
      return 0;
    }
    is_cal = get_be(tlv + VP_TLV_TYPE, 2) == VP_TLV_ORG_EXT && value_len >= 6 &&
             get_be(tlv + VP_TLV_ORG_ID, 3) == (cfg->tlv_org & 0xFFFFFF) &&
             get_be(tlv + VP_TLV_SUBTYPE, 3) == (cfg->tlv_subtype & 0xFFFFFF);
    if (is_cal) {
      if (value_len != VP_TLV_LENGTH_FIELD) {
        return 0;
      }
      msg->has_cal = 1;
      msg->tlv_org = (uint32_t)get_be(tlv + VP_TLV_ORG_ID, 3);
      msg->tlv_subtype = (uint32_t)get_be(tlv + VP_TLV_SUBTYPE, 3);
      msg->tlv_epoch = tlv[VP_TLV_EPOCH];
      msg->tlv_flags = tlv[VP_TLV_FLAGS];
      msg->tlv_slide = tlv[VP_TLV_SLIDE] & 0x1F;
      msg->tlv_tx_delay = (uint32_t)get_be(tlv + VP_TLV_TX_DELAY, 4);
      msg->tlv_rx_delay = (uint32_t)get_be(tlv + VP_TLV_RX_DELAY, 4);
      msg->tlv_trim = (int32_t)(uint32_t)get_be(tlv + VP_TLV_TRIM, 4);
    }
    pos += 4 + value_len;
  }
  return 1;
}

int vp_msg_decode(const uint8_t *frame, size_t len, int rx_status, const vp_codec_cfg_t *cfg,
                  vp_msg_t *msg)
{
  const uint8_t *ptp = frame + VP_ETH_HDR_LEN;
  int receives;

  memset(msg, 0, sizeof(*msg));

  // 1: end status
  if (rx_status != VP_RXST_GOOD) {
    return rx_status - 1;
  }

  // 2: ethernet
  if (len < VP_ETH_HDR_LEN) {
    return VP_DROP_NOT_PTP;
  }
  memcpy(msg->dst, frame, 6);
  memcpy(msg->src, frame + 6, 6);
  msg->ethertype = (uint16_t)get_be(frame + 12, 2);
  if ((memcmp(msg->dst, ptp_mcast, 6) != 0 && memcmp(msg->dst, cfg->mac, 6) != 0) ||
      msg->ethertype != VP_ETHERTYPE_PTP) {
    return VP_DROP_NOT_PTP;
  }

  // 3: whole header
  if (len < VP_ETH_HDR_LEN + VP_HDR_LEN) {
    return VP_DROP_MALFORMED;
  }
  msg->type = ptp[VP_HDR_TYPE] & 0xF;
  msg->major_sdo = ptp[VP_HDR_TYPE] >> 4;
  msg->version = ptp[VP_HDR_VERSION];
  msg->length = (uint16_t)get_be(ptp + VP_HDR_LENGTH, 2);
  msg->domain = ptp[VP_HDR_DOMAIN];
  msg->minor_sdo = ptp[VP_HDR_MINOR_SDO];
  msg->flags = (uint16_t)get_be(ptp + VP_HDR_FLAGS, 2);
  msg->correction = (int64_t)get_be(ptp + VP_HDR_CORRECTION, 8);
  msg->type_specific = (uint32_t)get_be(ptp + VP_HDR_TYPE_SPECIFIC, 4);
  msg->clock_id = get_be(ptp + VP_HDR_SOURCE_PORT, 8);
  msg->port = (uint16_t)get_be(ptp + VP_HDR_SOURCE_PORT + 8, 2);
  msg->seq = (uint16_t)get_be(ptp + VP_HDR_SEQUENCE, 2);
  msg->control = ptp[VP_HDR_CONTROL];
  msg->log_interval = ptp[VP_HDR_LOG_INTERVAL];

  // 4: version and domain
  if ((msg->version & 0xF) != VP_PTP_VERSION || msg->domain != cfg->domain) {
    return VP_DROP_VERSION;
  }

  // 5: type of the role
  if (cfg->master) {
    receives = msg->type == VP_MSG_DELAY_REQ;
  } else {
    receives = msg->type == VP_MSG_SYNC || msg->type == VP_MSG_FOLLOW_UP ||
               msg->type == VP_MSG_DELAY_RESP || msg->type == VP_MSG_ANNOUNCE ||
               msg->type == VP_MSG_SIGNALING;
  }
  if (!cfg->enable || !receives) {
    return VP_DROP_TYPE;
  }

  // 6: lengths, timestamp and tlv chain
  if (msg->length < vp_msg_min_length(msg->type) || (size_t)msg->length > len - VP_ETH_HDR_LEN) {
    return VP_DROP_MALFORMED;
  }
  if (has_timestamp(msg->type)) {
    msg->ts_sec = get_be(ptp + VP_BODY_TIMESTAMP, 6);
    msg->ts_ns = (uint32_t)get_be(ptp + VP_BODY_TIMESTAMP + 6, 4);
    if (msg->ts_ns >= VP_NS_PER_SEC) {
      return VP_DROP_MALFORMED;
    }
  }
  if (msg->type == VP_MSG_DELAY_RESP) {
    msg->target_clock_id = get_be(ptp + VP_BODY_REQ_PORT, 8);
    msg->target_port = (uint16_t)get_be(ptp + VP_BODY_REQ_PORT + 8, 2);
  }
  if (msg->type == VP_MSG_ANNOUNCE) {
    msg->utc_offset = (uint16_t)get_be(ptp + VP_ANN_UTC_OFFSET, 2);
    msg->priority1 = ptp[VP_ANN_PRIORITY1];
    msg->clock_class = ptp[VP_ANN_QUALITY];
    msg->clock_accuracy = ptp[VP_ANN_QUALITY + 1];
    msg->variance = (uint16_t)get_be(ptp + VP_ANN_QUALITY + 2, 2);
    msg->priority2 = ptp[VP_ANN_PRIORITY2];
    msg->gm_id = get_be(ptp + VP_ANN_GM_IDENTITY, 8);
    msg->steps_removed = (uint16_t)get_be(ptp + VP_ANN_STEPS_REMOVED, 2);
    msg->time_source = ptp[VP_ANN_TIME_SOURCE];
  }
  if (msg->type == VP_MSG_SIGNALING) {
    msg->target_clock_id = get_be(ptp + VP_BODY_TARGET_PORT, 8);
    msg->target_port = (uint16_t)get_be(ptp + VP_BODY_TARGET_PORT + 8, 2);
    if (!walk_tlvs(ptp, msg->length, cfg, msg)) {
      return VP_DROP_MALFORMED;
    }
  }
  return VP_ACCEPT;
}
